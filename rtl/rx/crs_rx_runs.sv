module crs_rx_runs
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // only the payload framing fields are read
    input crs_marks_t                 in_marks,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [BEAT_SYMS-1:0] in_ers,

    output logic                         out_valid_q,
    output logic           [  ILV_W-1:0] out_ilv_q,
    output crs_ers_count_t [ILV_MAX-1:0] out_cw_q
);

  // Eight parts of a beat, or four on beats too narrow to halve a quarter. A part of an even
  // width is two leaves, each taken symbol by symbol.
  localparam int unsigned Parts = (BEAT_SYMS % 8 == 0) ? 8 : 4;
  localparam int unsigned PartW = BEAT_SYMS / Parts;
  localparam int unsigned LeafW = (PartW % 2 == 0) ? PartW / 2 : PartW;
  localparam int unsigned IlvValues = 3;
  localparam logic [ERS_CNT_W-1:0] RhoSat = ERS_CNT_W'(ERS_RHO_SAT);
  localparam logic [ERS_RUN_CNT_W-1:0] CountSat = ERS_RUN_CNT_W'(ERS_RUNS + 1);
  // read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RunsLatency = 7;
  /* verilator lint_on UNUSEDPARAM */

  if (BEAT_SYMS % ILV_MAX != 0 || BEAT_SYMS > (1 << IDX_W) || ERS_RHO_SAT >= (1 << ERS_CNT_W))
  begin : g_param_check
    $error("crs_rx_runs: BEAT_SYMS must be a multiple of 4 and fit the beat index");
  end

  typedef logic [BEAT_SYMS-1:0] lanes_t;
  typedef logic [$clog2(BEAT_SYMS)-1:0] lane_idx_t;
  typedef lane_idx_t [BEAT_SYMS-1:0] lane_order_t;
  typedef lane_order_t [IlvValues-1:0] lane_orders_t;
  typedef logic [IlvValues-1:0][ILV_MAX-1:0][N_W-1:0] seg_table_t;

  // Marked symbols of a span of positions, or of a codeword so far. Run starts are positions in
  // the beat until the segment stage turns them into offsets in the codeword.
  typedef struct packed {
    logic                        first;
    logic                        last;
    logic [ERS_CNT_W-1:0]        rho;
    logic [ERS_RUN_CNT_W-1:0]    count;
    crs_ers_run_t [ERS_RUNS-1:0] runs;
  } span_t;

  typedef span_t [ILV_MAX-1:0] segs_t;

  typedef struct packed {
    logic [ILV_W-1:0]  close_ilv;
    logic [SLOT_W-1:0] close_phase;
    logic [ILV_W-1:0]  open_ilv;
    logic [SLOT_W-1:0] open_phase;
    logic [IDX_W-1:0]  open_idx;
    logic [QIDX_W-1:0] entry;
  } ctrl_t;

  // Position x of depth I holds lane I * (x mod W/I) + x div (W/I), so the lanes of one
  // codeword fill a segment of W/I positions in the codeword's own order.
  function automatic lane_orders_t lane_orders();
    lane_orders_t orders;
    int unsigned  depth;
    int unsigned  segment;
    for (int unsigned ilv = 0; ilv < IlvValues; ilv++) begin
      depth   = 1 << ilv;
      segment = BEAT_SYMS / depth;
      for (int unsigned pos = 0; pos < BEAT_SYMS; pos++) begin
        orders[ilv][pos] = lane_idx_t'(depth * (pos % segment) + pos / segment);
      end
    end
    return orders;
  endfunction

  // first position of each segment
  function automatic seg_table_t seg_starts();
    seg_table_t starts;
    for (int unsigned ilv = 0; ilv < IlvValues; ilv++) begin
      for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
        starts[ilv][phase] = N_W'(phase * (BEAT_SYMS >> ilv));
      end
    end
    return starts;
  endfunction

  localparam lane_orders_t LaneOrders = lane_orders();
  localparam seg_table_t SegStarts = seg_starts();

  function automatic logic [SLOT_W-1:0] phase_mask(input logic [ILV_W-1:0] ilv);
    return SLOT_W'(ilv_depth(ilv) - 1'b1);
  endfunction

  function automatic logic [N_W-1:0] seg_len(input logic [ILV_W-1:0] ilv);
    return N_W'(BEAT_SYMS) >> ilv;
  endfunction

  function automatic logic [ERS_CNT_W-1:0] sat_add(input logic [ERS_CNT_W-1:0] left,
                                                   input logic [ERS_CNT_W-1:0] right);
    logic [ERS_CNT_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum > {1'b0, RhoSat}) ? RhoSat : sum[ERS_CNT_W-1:0];
  endfunction

  // one symbol
  function automatic span_t single(input logic marked, input logic [N_W-1:0] pos);
    span_t span;
    span = '0;
    span.first = marked;
    span.last = marked;
    span.rho = ERS_CNT_W'(marked);
    span.count = ERS_RUN_CNT_W'(marked);
    if (marked) span.runs[0] = '{start: pos, len: ERS_CNT_W'(1)};
    return span;
  endfunction

  // A run that reaches the end of head and the start of tail is one run, so its length is
  // added and the runs of tail move up by one less. Runs past the first ERS_RUNS are counted only.
  function automatic span_t append(input span_t head, input span_t tail);
    span_t                     joined;
    logic                      merge;
    logic  [  ERS_RUN_CNT_W:0] count;
    logic  [ERS_RUN_CNT_W-1:0] pick;
    merge = head.last && tail.first;
    count = {1'b0, head.count} + {1'b0, tail.count} - (ERS_RUN_CNT_W + 1)'(merge);
    joined.first = head.first;
    joined.last = tail.last;
    joined.rho = sat_add(head.rho, tail.rho);
    joined.count = (count > {1'b0, CountSat}) ? CountSat : count[ERS_RUN_CNT_W-1:0];
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      joined.runs[run] = '0;
      pick = ERS_RUN_CNT_W'(run) - head.count + ERS_RUN_CNT_W'(merge);
      if (ERS_RUN_CNT_W'(run) < head.count) begin
        joined.runs[run] = head.runs[run];
        if (merge && (ERS_RUN_CNT_W'(run + 1) == head.count)) begin
          joined.runs[run].len = sat_add(head.runs[run].len, tail.runs[0].len);
        end
      end else begin
        for (int unsigned from = 0; from < ERS_RUNS; from ++) begin
          if (pick == ERS_RUN_CNT_W'(from)) joined.runs[run] = tail.runs[from];
        end
      end
    end
    return joined;
  endfunction

  // a leaf of LeafW positions, symbol by symbol
  function automatic span_t leaf(input logic [LeafW-1:0] marked, input int unsigned pos);
    span_t span;
    span = single(marked[0], N_W'(pos));
    for (int unsigned sym = 1; sym < LeafW; sym++) begin
      span = append(span, single(marked[sym], N_W'(pos + sym)));
    end
    return span;
  endfunction

  // beat decode
  logic                open_q;
  logic   [ ILV_W-1:0] open_ilv_q;
  logic   [SLOT_W-1:0] open_phase_q;
  logic                start_s0;
  logic                close_s0;
  logic                emit_s0;
  logic                abort_s0;
  logic   [ IDX_W-1:0] close_hi_s0;
  lanes_t              close_lane_s0;
  lanes_t              open_lane_s0;
  lanes_t              close_pos_s0;
  lanes_t              open_pos_s0;
  ctrl_t               ctrl_s0;

  assign start_s0 = in_marks.valid && in_marks.sop && (in_marks.sop_kind == KIND_PAYLOAD);
  assign close_s0 = in_marks.valid && in_marks.eop && (in_marks.eop_kind == KIND_PAYLOAD);
  assign abort_s0 = in_marks.abort && (in_marks.abort_kind == KIND_PAYLOAD);
  // an end with no open block gives no result
  assign emit_s0 = close_s0 && open_q;
  assign close_hi_s0 = close_s0 ? in_marks.eop_idx : IDX_W'(BEAT_SYMS - 1);

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      close_lane_s0[lane] = in_ers[lane] && (IDX_W'(lane) <= close_hi_s0);
      open_lane_s0[lane]  = in_ers[lane] && (IDX_W'(lane) >= in_marks.sop_idx);
    end
  end

  // lanes to positions, each region under its own depth
  always_comb begin
    for (int unsigned pos = 0; pos < BEAT_SYMS; pos++) begin
      unique case (open_ilv_q)
        2'd0: close_pos_s0[pos] = close_lane_s0[LaneOrders[0][pos]];
        2'd1: close_pos_s0[pos] = close_lane_s0[LaneOrders[1][pos]];
        default: close_pos_s0[pos] = close_lane_s0[LaneOrders[2][pos]];
      endcase
      unique case (in_marks.sop_prof.ilv)
        2'd0: open_pos_s0[pos] = open_lane_s0[LaneOrders[0][pos]];
        2'd1: open_pos_s0[pos] = open_lane_s0[LaneOrders[1][pos]];
        default: open_pos_s0[pos] = open_lane_s0[LaneOrders[2][pos]];
      endcase
    end
  end

  assign ctrl_s0 = '{
          close_ilv: open_ilv_q,
          close_phase: open_phase_q,
          open_ilv: in_marks.sop_prof.ilv,
          open_phase: in_marks.sop_idx[SLOT_W-1:0] & phase_mask(in_marks.sop_prof.ilv),
          open_idx: in_marks.sop_idx,
          entry: in_marks.eop_entry
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_ilv_q   <= '0;
      open_phase_q <= '0;
    end else begin
      if (start_s0 || abort_s0 || close_s0) open_q <= start_s0;
      if (start_s0) begin
        open_ilv_q   <= ctrl_s0.open_ilv;
        open_phase_q <= ctrl_s0.open_phase;
      end
    end
  end

  // stage 1: positions
  logic   valid_s1;
  logic   start_s1;
  logic   emit_s1;
  ctrl_t  ctrl_s1;
  lanes_t close_pos_s1;
  lanes_t open_pos_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      start_s1 <= 1'b0;
      emit_s1  <= 1'b0;
    end else begin
      valid_s1 <= in_marks.valid;
      start_s1 <= start_s0;
      emit_s1  <= emit_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_marks.valid) begin
      ctrl_s1      <= ctrl_s0;
      close_pos_s1 <= close_pos_s0;
      open_pos_s1  <= open_pos_s0;
    end
  end

  // parts of the beat
  span_t [Parts-1:0] close_part_s1;
  span_t [Parts-1:0] open_part_s1;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    if (LeafW == PartW) begin : g_leaf
      assign close_part_s1[part] = leaf(close_pos_s1[part*PartW+:LeafW], part * PartW);
      assign open_part_s1[part]  = leaf(open_pos_s1[part*PartW+:LeafW], part * PartW);
    end else begin : g_pair
      assign close_part_s1[part] = append(
          leaf(
              close_pos_s1[part*PartW+:LeafW], part * PartW
          ),
          leaf(
              close_pos_s1[part*PartW+LeafW+:LeafW], part * PartW + LeafW)
      );
      assign open_part_s1[part] = append(
          leaf(
              open_pos_s1[part*PartW+:LeafW], part * PartW
          ),
          leaf(
              open_pos_s1[part*PartW+LeafW+:LeafW], part * PartW + LeafW)
      );
    end
  end

  // stage 2: quarters
  logic              valid_s2;
  logic              start_s2;
  logic              emit_s2;
  ctrl_t             ctrl_s2;
  span_t [Parts-1:0] close_part_s2;
  span_t [Parts-1:0] open_part_s2;
  segs_t             close_quarter_s2;
  segs_t             open_quarter_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      start_s2 <= 1'b0;
      emit_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      start_s2 <= start_s1;
      emit_s2  <= emit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctrl_s2       <= ctrl_s1;
      close_part_s2 <= close_part_s1;
      open_part_s2  <= open_part_s1;
    end
  end

  for (genvar quarter = 0; quarter < ILV_MAX; quarter++) begin : g_quarter
    if (Parts == ILV_MAX) begin : g_part
      assign close_quarter_s2[quarter] = close_part_s2[quarter];
      assign open_quarter_s2[quarter]  = open_part_s2[quarter];
    end else begin : g_join
      assign close_quarter_s2[quarter] = append(
          close_part_s2[2*quarter], close_part_s2[2*quarter+1]
      );
      assign open_quarter_s2[quarter] = append(open_part_s2[2*quarter], open_part_s2[2*quarter+1]);
    end
  end

  // stage 3: halves for depths 1 and 2
  logic  valid_s3;
  logic  start_s3;
  logic  emit_s3;
  ctrl_t ctrl_s3;
  segs_t close_seg_s3;
  segs_t open_seg_s3;
  segs_t close_half_s3;
  segs_t open_half_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      start_s3 <= 1'b0;
      emit_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      start_s3 <= start_s2;
      emit_s3  <= emit_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      ctrl_s3      <= ctrl_s2;
      close_seg_s3 <= close_quarter_s2;
      open_seg_s3  <= open_quarter_s2;
    end
  end

  always_comb begin
    close_half_s3 = close_seg_s3;
    open_half_s3  = open_seg_s3;
    if (ctrl_s3.close_ilv != 2'd2) begin
      close_half_s3[0] = append(close_seg_s3[0], close_seg_s3[1]);
      close_half_s3[1] = append(close_seg_s3[2], close_seg_s3[3]);
    end
    if (ctrl_s3.open_ilv != 2'd2) begin
      open_half_s3[0] = append(open_seg_s3[0], open_seg_s3[1]);
      open_half_s3[1] = append(open_seg_s3[2], open_seg_s3[3]);
    end
  end

  // stage 4: whole beat for depth 1
  logic  valid_s4;
  logic  start_s4;
  logic  emit_s4;
  ctrl_t ctrl_s4;
  segs_t close_seg_s4;
  segs_t open_seg_s4;
  segs_t close_full_s4;
  segs_t open_full_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      start_s4 <= 1'b0;
      emit_s4  <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
      start_s4 <= start_s3;
      emit_s4  <= emit_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      ctrl_s4      <= ctrl_s3;
      close_seg_s4 <= close_half_s3;
      open_seg_s4  <= open_half_s3;
    end
  end

  always_comb begin
    close_full_s4 = close_seg_s4;
    open_full_s4  = open_seg_s4;
    if (ctrl_s4.close_ilv == 2'd0) close_full_s4[0] = append(close_seg_s4[0], close_seg_s4[1]);
    if (ctrl_s4.open_ilv == 2'd0) open_full_s4[0] = append(open_seg_s4[0], open_seg_s4[1]);
  end

  // Offset in codeword c of position x of its segment p is x + base, with base
  // -((s + c) div I) - p * W/I in the block's first beat, s its start index, and W/I
  // more in each later beat.
  logic [ILV_MAX-1:0][N_W-1:0] open_base_s4;

  always_comb begin
    logic [IDX_W:0]    skipped;
    logic [SLOT_W-1:0] phase;
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      skipped = ({1'b0, ctrl_s4.open_idx} + (IDX_W + 1)'(slot)) >> ctrl_s4.open_ilv;
      phase   = (SLOT_W'(slot) + ctrl_s4.open_phase) & phase_mask(ctrl_s4.open_ilv);
      unique case (ctrl_s4.open_ilv)
        2'd0: open_base_s4[slot] = -N_W'(skipped) - SegStarts[0][phase];
        2'd1: open_base_s4[slot] = -N_W'(skipped) - SegStarts[1][phase];
        default: open_base_s4[slot] = -N_W'(skipped) - SegStarts[2][phase];
      endcase
    end
  end

  // stage 5: segment of each codeword, in its own offsets
  logic                         valid_s5;
  logic                         start_s5;
  logic                         emit_s5;
  ctrl_t                        ctrl_s5;
  segs_t                        close_seg_s5;
  segs_t                        open_seg_s5;
  logic  [ILV_MAX-1:0][N_W-1:0] open_base_s5;
  logic  [ILV_MAX-1:0][N_W-1:0] close_base_s5;
  segs_t                        close_cw_s5;
  segs_t                        open_cw_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      start_s5 <= 1'b0;
      emit_s5  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      start_s5 <= start_s4;
      emit_s5  <= emit_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      ctrl_s5      <= ctrl_s4;
      close_seg_s5 <= close_full_s4;
      open_seg_s5  <= open_full_s4;
      open_base_s5 <= open_base_s4;
    end
  end

  // the base of the open block for its next beat
  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        close_base_s5[slot] <= start_s5 ? open_base_s5[slot] + seg_len(ctrl_s5.open_ilv) :
            close_base_s5[slot] + seg_len(ctrl_s5.close_ilv);
      end
    end
  end

  function automatic span_t to_offsets(input span_t span, input logic [N_W-1:0] base);
    span_t moved;
    moved = span;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      if (span.runs[run].len != '0) moved.runs[run].start = span.runs[run].start + base;
    end
    return moved;
  endfunction

  always_comb begin
    logic [SLOT_W-1:0] phase;
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      phase = (SLOT_W'(slot) + ctrl_s5.close_phase) & phase_mask(ctrl_s5.close_ilv);
      close_cw_s5[slot] = to_offsets(close_seg_s5[phase], close_base_s5[slot]);
      phase = (SLOT_W'(slot) + ctrl_s5.open_phase) & phase_mask(ctrl_s5.open_ilv);
      open_cw_s5[slot] = to_offsets(open_seg_s5[phase], open_base_s5[slot]);
    end
  end

  // stage 6: codeword tallies
  logic  valid_s6;
  logic  start_s6;
  logic  emit_s6;
  // verilator lint_off UNUSEDSIGNAL
  // the last stage reads only the closing block's fields
  ctrl_t ctrl_s6;
  // verilator lint_on UNUSEDSIGNAL
  segs_t close_cw_s6;
  segs_t open_cw_s6;
  segs_t tally_s6;
  segs_t joined_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      start_s6 <= 1'b0;
      emit_s6  <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
      start_s6 <= start_s5;
      emit_s6  <= emit_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      ctrl_s6     <= ctrl_s5;
      close_cw_s6 <= close_cw_s5;
      open_cw_s6  <= open_cw_s5;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      joined_s6[slot] = append(tally_s6[slot], close_cw_s6[slot]);
    end
  end

  // a block start replaces the tallies of the block before it
  always_ff @(posedge clk) begin
    if (valid_s6) tally_s6 <= start_s6 ? open_cw_s6 : joined_s6;
  end

  // stage 7: results of the closing block in codeword order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= emit_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_s6) begin
      out_ilv_q <= ctrl_s6.close_ilv;
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        out_cw_q[slot] <= '0;
        if (SLOT_W'(slot) <= phase_mask(ctrl_s6.close_ilv)) begin
          out_cw_q[slot] <= '{
              entry: ctrl_s6.entry + QIDX_W'(slot),
              run_cnt: joined_s6[slot].count,
              ers: '{rho: joined_s6[slot].rho, runs: joined_s6[slot].runs}
          };
        end
      end
    end
  end

endmodule
