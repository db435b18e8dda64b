module crs_rx_front
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned N_MAX     = 1023,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M,
    localparam int unsigned RxInW     = SymsW * (1 + REL_W)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,

    input  logic                    s_axis_rx_tvalid,
    output logic                    s_axis_rx_tready,
    input  logic [       RxInW-1:0] s_axis_rx_tdata,
    input  logic [RX_IN_USER_W-1:0] s_axis_rx_tuser,

    input logic                               regs_front_commit_q,
    input crs_profile_t                       regs_front_prof_q,
    input logic         [1:0]                 regs_front_hbank_valid_q,
    input logic         [1:0][HDR_SYMS_W-1:0] regs_front_hbank_syms_q,

    output logic [TAG_W-1:0] front_regs_cur_tag_q,
    output logic             front_regs_pend_q,
    output logic [      1:0] front_regs_hbank_use_q,

    output crs_marks_t                        front_rx_marks_q,
    output logic       [           SymsW-1:0] front_rx_hard_q,
    output logic       [           SymsW-1:0] front_rx_second_q,
    output logic       [BEAT_SYMS*CONF_W-1:0] front_rx_conf_q,
    output logic       [    SymsW*CONF_W-1:0] front_rx_bitconf_q,
    output logic       [       BEAT_SYMS-1:0] front_rx_ers_q,

    output logic                         front_ers_valid_q,
    output logic           [  ILV_W-1:0] front_ers_ilv_q,
    output crs_ers_count_t [ILV_MAX-1:0] front_ers_cw_q
);

  // span of a block measured from the first symbol of its current beat
  localparam int unsigned SpanW = $clog2(ILV_MAX * N_MAX + BEAT_SYMS);
  localparam int unsigned GapW = $clog2(CW_GAP_MAX + 1);
  localparam int unsigned SpacingW = $clog2(CW_MIN_CYCLES + 1);
  localparam int unsigned LevelsW = SymsW * REL_W;
  localparam int unsigned BitConfW = SymsW * CONF_W;
  localparam int unsigned SymConfW = BEAT_SYMS * CONF_W;
  localparam int unsigned SymBitConfW = GF_M * CONF_W;
  localparam logic [SpanW-1:0] BeatSpan = SpanW'(BEAT_SYMS);
  localparam logic [SpanW-1:0] TwoBeatSpan = SpanW'(2 * BEAT_SYMS);
  localparam logic [IDX_W:0] IdxLimit = (IDX_W + 1)'(BEAT_SYMS);
  localparam logic [GapW-1:0] GapLast = GapW'(CW_GAP_MAX);
  localparam logic [SpacingW-1:0] SpacingMin = SpacingW'(CW_MIN_CYCLES);
  // a row in stage 2 reaches the output two edges later
  localparam logic [ROW_W-1:0] RowLeadS2 = ROW_W'(2);

  typedef struct packed {
    crs_kind_e        kind;
    crs_profile_t     prof;
    logic [ROW_W-1:0] start_row;
  } open_ctx_t;

  // stage 1: input registers
  crs_rx_in_tuser_t               rx_user;
  logic                           rx_accept;
  logic                           accept_s1;
  crs_rx_in_tuser_t               user_s1;
  logic             [  SymsW-1:0] hard_s1;
  logic             [LevelsW-1:0] level_s1;

  assign rx_user   = crs_rx_in_tuser_t'(s_axis_rx_tuser);
  assign rx_accept = s_axis_rx_tvalid && s_axis_rx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_s1 <= 1'b0;
    end else begin
      accept_s1 <= rx_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_s1 <= '0;
    end else if (rx_accept) begin
      user_s1 <= rx_user;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_accept) begin
      hard_s1  <= s_axis_rx_tdata[SymsW-1:0];
      level_s1 <= s_axis_rx_tdata[RxInW-1:SymsW];
    end
  end

  // profile load after reset, then tready
  logic prof_loaded_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_loaded_s1   <= 1'b0;
      s_axis_rx_tready <= 1'b0;
    end else begin
      if (!prof_loaded_s1) prof_loaded_s1 <= 1'b1;
      if (prof_loaded_s1 && !s_axis_rx_tready) s_axis_rx_tready <= 1'b1;
    end
  end

  // pending and current profile
  logic         open_d;
  logic         strobe_s1;
  logic         prof_take_s1;
  logic         cur_load_en;
  logic         pend_load_en;
  logic         pend_valid_en;
  logic         status_en;
  logic         status_synced_s1;
  logic         pend_valid_s1;
  logic         pend_valid_d;
  crs_profile_t pend_prof_s1;
  crs_profile_t cur_prof_s1;
  crs_profile_t cur_prof_d;
  crs_profile_t adopt_prof_s1;

  assign strobe_s1 = accept_s1 && user_s1.sop;
  // a strobe always adopts, otherwise wait until no codeword is open after the stage 2 row
  assign prof_take_s1 = prof_loaded_s1 && pend_valid_s1 && (strobe_s1 || !open_d);
  assign adopt_prof_s1 = pend_valid_s1 ? pend_prof_s1 : cur_prof_s1;
  assign cur_load_en = !prof_loaded_s1 || prof_take_s1;
  assign pend_load_en = prof_loaded_s1 && regs_front_commit_q;
  assign pend_valid_en = cur_load_en || pend_load_en;

  always_comb begin
    cur_prof_d   = cur_prof_s1;
    pend_valid_d = pend_valid_s1;
    if (!prof_loaded_s1) begin
      cur_prof_d   = regs_front_prof_q;
      pend_valid_d = 1'b0;
    end else begin
      if (prof_take_s1) begin
        cur_prof_d   = pend_prof_s1;
        pend_valid_d = 1'b0;
      end
      if (regs_front_commit_q) pend_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_prof_s1 <= '0;
    end else if (cur_load_en) begin
      cur_prof_s1 <= cur_prof_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_s1 <= 1'b0;
    end else if (pend_valid_en) begin
      pend_valid_s1 <= pend_valid_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_prof_s1 <= '0;
    end else if (pend_load_en) begin
      pend_prof_s1 <= regs_front_prof_q;
    end
  end

  // status copies read by the register block
  assign status_en = !status_synced_s1 || pend_valid_en;

  // rst_edge_n may release after rst_n, so the first edge after it copies the state unconditionally
  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      status_synced_s1 <= 1'b0;
    end else if (!status_synced_s1) begin
      status_synced_s1 <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      front_regs_cur_tag_q <= '0;
      front_regs_pend_q    <= 1'b0;
    end else if (status_en) begin
      front_regs_cur_tag_q <= cur_prof_d.tag;
      front_regs_pend_q    <= pend_valid_d;
    end
  end

  // strobe check
  logic             hbank_ok_s1;
  logic             header_bad_s1;
  logic             reject_s1;
  logic             start_s1;
  logic             rej_s1;
  logic [SpanW-1:0] start_span_s1;

  always_comb begin
    case (adopt_prof_s1.hbank)
      HBANK_0: hbank_ok_s1 = regs_front_hbank_valid_q[0];
      HBANK_1: hbank_ok_s1 = regs_front_hbank_valid_q[1];
      HBANK_NONE: hbank_ok_s1 = 1'b0;
      default: hbank_ok_s1 = 1'b0;
    endcase
  end

  assign header_bad_s1 = (user_s1.kind == KIND_HEADER) && ((user_s1.sop_idx != '0) || !hbank_ok_s1);
  assign reject_s1 = ({1'b0, user_s1.sop_idx} >= IdxLimit) || header_bad_s1;
  assign start_s1 = strobe_s1 && !reject_s1;
  assign rej_s1 = strobe_s1 && reject_s1;
  // a header starts at symbol 0 and takes its length from its bank
  assign start_span_s1 = (user_s1.kind == KIND_HEADER) ?
      SpanW'(regs_front_hbank_syms_q[adopt_prof_s1.hbank == HBANK_1]) :
      (SpanW'(adopt_prof_s1.n) << adopt_prof_s1.ilv) + SpanW'(user_s1.sop_idx);

  // A header is one codeword under any depth, so its marks carry I = 1 and
  // later units can take I from the profile alone.
  crs_profile_t start_prof_s1;

  always_comb begin
    start_prof_s1 = adopt_prof_s1;
    if (user_s1.kind == KIND_HEADER) start_prof_s1.ilv = '0;
  end

  // bit confidences
  logic [BitConfW-1:0] bitconf_s1;

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < SymsW; bit_idx++) begin
      bitconf_s1[bit_idx*CONF_W+:CONF_W] = level_s1[bit_idx*REL_W+:CONF_W] ^
          {CONF_W{!level_s1[bit_idx*REL_W+CONF_W]}};
    end
  end

  // burst state, kept on every accepted beat
  logic [BEAT_SYMS-1:0] mark_bits_s2;
  logic                 mark_err_s2;
  // read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                 mark_valid_s2;
  logic                 burst_open_s2;
  // verilator lint_on UNUSEDSIGNAL

  crs_rx_marks #(
      .BEAT_SYMS(BEAT_SYMS)
  ) u_marks (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_accept  (accept_s1),
      .in_marks   (user_s1.burst),
      .out_valid_q(mark_valid_s2),
      .out_bits_q (mark_bits_s2),
      .out_open_q (burst_open_s2),
      .out_err_q  (mark_err_s2)
  );

  // stage 2 registers
  logic                        accept_s2;
  logic                        start_s2;
  logic                        rej_s2;
  logic         [   IDX_W-1:0] idx_s2;
  crs_kind_e                   kind_s2;
  crs_profile_t                prof_s2;
  logic         [   SpanW-1:0] start_span_s2;
  logic         [   SymsW-1:0] hard_s2;
  logic         [BitConfW-1:0] bitconf_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_s2 <= 1'b0;
      start_s2  <= 1'b0;
      rej_s2    <= 1'b0;
    end else begin
      accept_s2 <= accept_s1;
      start_s2  <= start_s1;
      rej_s2    <= rej_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_s2        <= '0;
      kind_s2       <= KIND_PAYLOAD;
      prof_s2       <= '0;
      start_span_s2 <= '0;
    end else if (strobe_s1) begin
      idx_s2        <= user_s1.sop_idx;
      kind_s2       <= user_s1.kind;
      prof_s2       <= start_prof_s1;
      start_span_s2 <= start_span_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s1) begin
      hard_s2    <= hard_s1;
      bitconf_s2 <= bitconf_s1;
    end
  end

  // framing state of the open codeword
  logic                  open_s2;
  logic      [SpanW-1:0] remaining_s2;
  logic                  ends_next_s2;
  logic      [ GapW-1:0] gap_s2;
  open_ctx_t             open_ctx_s2;
  logic      [ROW_W-1:0] row_s2;

  logic                  strobe_s2;
  logic                  tail_fits_s2;
  logic                  old_ends_s2;
  logic                  old_abort_s2;
  logic                  new_ends_s2;
  logic                  open_en;
  logic                  remaining_en;
  logic                  gap_en;
  logic      [SpanW-1:0] remaining_d;
  logic                  ends_next_d;
  logic      [ GapW-1:0] gap_d;

  assign row_s2 = front_rx_marks_q.row + RowLeadS2;
  assign strobe_s2 = start_s2 || rej_s2;
  // the open codeword ends before the strobe's symbol
  assign tail_fits_s2 = ends_next_s2 && (remaining_s2 <= SpanW'(idx_s2));
  assign old_ends_s2 = open_s2 && accept_s2 && ends_next_s2 && (!strobe_s2 || tail_fits_s2);
  assign old_abort_s2 = open_s2 && (accept_s2 ? (strobe_s2 && !tail_fits_s2) : (gap_s2 == GapLast));
  assign new_ends_s2 = start_s2 && (start_span_s2 <= BeatSpan);

  assign open_d = start_s2 ? !new_ends_s2 : (open_s2 && !old_ends_s2 && !old_abort_s2);
  assign open_en = start_s2 || old_ends_s2 || old_abort_s2;
  assign remaining_en = start_s2 || (open_s2 && accept_s2 && !ends_next_s2);
  assign remaining_d = (start_s2 ? start_span_s2 : remaining_s2) - BeatSpan;
  assign ends_next_d = start_s2 ? (start_span_s2 <= TwoBeatSpan) : (remaining_s2 <= TwoBeatSpan);
  assign gap_en = start_s2 || (open_s2 && !accept_s2);
  assign gap_d = start_s2 ? '0 : gap_s2 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_s2 <= 1'b0;
    end else if (open_en) begin
      open_s2 <= open_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_s2 <= '0;
      ends_next_s2 <= 1'b0;
    end else if (remaining_en) begin
      remaining_s2 <= remaining_d;
      ends_next_s2 <= ends_next_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_s2 <= '0;
    end else if (gap_en) begin
      gap_s2 <= gap_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ctx_s2 <= '0;
    end else if (start_s2) begin
      open_ctx_s2 <= '{kind: kind_s2, prof: prof_s2, start_row: row_s2};
    end
  end

  // lanes of the codeword open before the beat and of the one it starts
  logic [BEAT_SYMS-1:0] old_lanes_s2;
  logic [BEAT_SYMS-1:0] new_lanes_s2;
  logic                 old_ers_s2;
  logic                 new_ers_s2;
  logic                 old_header_s2;
  logic                 new_header_s2;
  logic [BEAT_SYMS-1:0] ers_s2;
  logic [BEAT_SYMS-1:0] header_marked_s2;

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      old_lanes_s2[lane] = open_s2 && accept_s2 && (SpanW'(lane) < remaining_s2) &&
          (!strobe_s2 || (IDX_W'(lane) < idx_s2));
      new_lanes_s2[lane] = start_s2 && (IDX_W'(lane) >= idx_s2) && (SpanW'(lane) < start_span_s2);
    end
  end

  assign old_ers_s2 = open_ctx_s2.prof.ers_max != '0;
  assign new_ers_s2 = prof_s2.ers_max != '0;
  assign old_header_s2 = open_ctx_s2.kind == KIND_HEADER;
  assign new_header_s2 = kind_s2 == KIND_HEADER;

  // marks act only under a profile with ers_max above zero
  assign ers_s2 = mark_bits_s2 &
      ((old_lanes_s2 & {BEAT_SYMS{old_ers_s2 && !old_header_s2}}) |
       (new_lanes_s2 & {BEAT_SYMS{new_ers_s2 && !new_header_s2}}));
  assign header_marked_s2 = mark_bits_s2 &
      ((old_lanes_s2 & {BEAT_SYMS{old_ers_s2 && old_header_s2}}) |
       (new_lanes_s2 & {BEAT_SYMS{new_ers_s2 && new_header_s2}}));

  // row marks
  crs_marks_t marks_s2;

  always_comb begin
    marks_s2          = '0;
    marks_s2.mark_err = mark_err_s2;
    marks_s2.valid    = accept_s2;
    marks_s2.sop      = start_s2;
    marks_s2.rej      = rej_s2;
    if (strobe_s2) begin
      marks_s2.sop_idx  = idx_s2;
      marks_s2.sop_kind = kind_s2;
      marks_s2.sop_prof = prof_s2;
    end
    if (old_ends_s2) begin
      marks_s2.eop           = 1'b1;
      marks_s2.eop_idx       = IDX_W'(remaining_s2 - 1'b1);
      marks_s2.eop_kind      = open_ctx_s2.kind;
      marks_s2.eop_prof      = open_ctx_s2.prof;
      marks_s2.eop_start_row = open_ctx_s2.start_row;
    end else if (new_ends_s2) begin
      marks_s2.eop           = 1'b1;
      marks_s2.eop_idx       = IDX_W'(start_span_s2 - 1'b1);
      marks_s2.eop_kind      = kind_s2;
      marks_s2.eop_prof      = prof_s2;
      marks_s2.eop_start_row = row_s2;
    end
    if (old_abort_s2) begin
      marks_s2.abort      = 1'b1;
      marks_s2.abort_kind = open_ctx_s2.kind;
      marks_s2.abort_tag  = open_ctx_s2.prof.tag;
    end
  end

  // symbol confidence as the minimum over its bits
  logic [SymConfW-1:0] conf_s2;

  always_comb begin
    for (int unsigned sym = 0; sym < BEAT_SYMS; sym++) begin
      logic above_zero;
      logic above_one;
      logic all_three;
      above_zero = 1'b1;
      above_one  = 1'b1;
      all_three  = 1'b1;
      for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
        above_zero = above_zero && (bitconf_s2[(sym*GF_M+bit_idx)*CONF_W+:CONF_W] != '0);
        above_one  = above_one && bitconf_s2[(sym*GF_M+bit_idx)*CONF_W+1];
        all_three  = all_three && (bitconf_s2[(sym*GF_M+bit_idx)*CONF_W+:CONF_W] == '1);
      end
      conf_s2[sym*CONF_W+:CONF_W] = {above_one, all_three || (above_zero && !above_one)};
    end
  end

  // stage 3 registers
  crs_marks_t                 marks_s3;
  logic       [    SymsW-1:0] hard_s3;
  logic       [ BitConfW-1:0] bitconf_s3;
  logic       [ SymConfW-1:0] conf_s3;
  logic       [BEAT_SYMS-1:0] ers_s3;
  logic       [BEAT_SYMS-1:0] header_marked_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_s3 <= '0;
    end else begin
      marks_s3 <= marks_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s2) begin
      hard_s3          <= hard_s2;
      bitconf_s3       <= bitconf_s2;
      conf_s3          <= conf_s2;
      ers_s3           <= ers_s2;
      header_marked_s3 <= header_marked_s2;
    end
  end

  // header spacing and queue entries
  logic                      header_end_s3;
  logic                      overrun_s3;
  logic                      entry_alloc_s3;
  logic                      spacing_en;
  logic       [SpacingW-1:0] spacing_s3;
  logic       [  QIDX_W-1:0] entry_s3;
  crs_marks_t                out_marks_s3;

  assign header_end_s3 = marks_s3.eop && (marks_s3.eop_kind == KIND_HEADER);
  assign overrun_s3 = header_end_s3 && (spacing_s3 < SpacingMin);
  assign entry_alloc_s3 = marks_s3.eop && !overrun_s3;
  assign spacing_en = (header_end_s3 && !overrun_s3) || (spacing_s3 != SpacingMin);

  // no header taken since reset counts as a distant one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_s3 <= SpacingMin;
    end else if (spacing_en) begin
      spacing_s3 <= (header_end_s3 && !overrun_s3) ? SpacingW'(1) : spacing_s3 + 1'b1;
    end
  end

  // a block takes I entries, codeword 0 first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_s3 <= '0;
    end else if (entry_alloc_s3) begin
      entry_s3 <= entry_s3 + QIDX_W'(ilv_depth(marks_s3.eop_prof.ilv));
    end
  end

  always_comb begin
    out_marks_s3             = marks_s3;
    out_marks_s3.row         = front_rx_marks_q.row + 1'b1;
    out_marks_s3.eop_overrun = overrun_s3;
    out_marks_s3.eop_entry   = entry_alloc_s3 ? entry_s3 : '0;
  end

  // second-best symbol flips the lowest least-confident bit
  logic [SymsW-1:0] second_s3;

  always_comb begin
    for (int unsigned sym = 0; sym < BEAT_SYMS; sym++) begin
      logic found;
      found = 1'b0;
      for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
        second_s3[sym*GF_M+bit_idx] = hard_s3[sym*GF_M+bit_idx];
        if (!found && (bitconf_s3[(sym*GF_M+bit_idx)*CONF_W+:CONF_W] ==
                       conf_s3[sym*CONF_W+:CONF_W])) begin
          second_s3[sym*GF_M+bit_idx] = !hard_s3[sym*GF_M+bit_idx];
          found = 1'b1;
        end
      end
    end
  end

  // marked header symbols at confidence 0
  logic [BitConfW-1:0] bitconf_kept_s3;

  always_comb begin
    for (int unsigned sym = 0; sym < BEAT_SYMS; sym++) begin
      bitconf_kept_s3[sym*SymBitConfW+:SymBitConfW] = bitconf_s3[sym*SymBitConfW+:SymBitConfW] &
          {SymBitConfW{!header_marked_s3[sym]}};
    end
  end

  // stage 4: outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_rx_marks_q <= '0;
    end else begin
      front_rx_marks_q <= out_marks_s3;
    end
  end

  // H banks in use by the receive side
  // A header that has just ended keeps its bank marked until it reaches the
  // output row, where the header decoder marks it in turn. An aborted header
  // keeps it for the same stages, and a header open in stage 2 keeps it while
  // the strobe behind it adopts another profile in stage 1.
  logic [1:0] hbank_use_d;
  logic [1:0] open_hbank_s2;
  logic [1:0] abort_hbank_s2;
  logic [1:0] abort_hbank_s3;
  logic [1:0] abort_hbank_s4;

  function automatic logic [1:0] hbank_bits(input crs_hbank_e hbank);
    return {hbank == HBANK_1, hbank == HBANK_0};
  endfunction

  always_comb begin
    open_hbank_s2  = '0;
    abort_hbank_s2 = '0;
    if (open_s2 && (open_ctx_s2.kind == KIND_HEADER)) begin
      open_hbank_s2 = hbank_bits(open_ctx_s2.prof.hbank);
    end
    if (start_s2 && (kind_s2 == KIND_HEADER)) begin
      open_hbank_s2 = open_hbank_s2 | hbank_bits(prof_s2.hbank);
    end
    if (old_abort_s2 && (open_ctx_s2.kind == KIND_HEADER)) begin
      abort_hbank_s2 = hbank_bits(open_ctx_s2.prof.hbank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_hbank_s3 <= '0;
      abort_hbank_s4 <= '0;
    end else begin
      abort_hbank_s3 <= abort_hbank_s2;
      abort_hbank_s4 <= abort_hbank_s3;
    end
  end

  always_comb begin
    hbank_use_d = hbank_bits(cur_prof_d.hbank) | open_hbank_s2 | abort_hbank_s3 | abort_hbank_s4;
    if (pend_valid_d) begin
      hbank_use_d = hbank_use_d |
          hbank_bits(pend_load_en ? regs_front_prof_q.hbank : pend_prof_s1.hbank);
    end
    if (marks_s2.eop && (marks_s2.eop_kind == KIND_HEADER)) begin
      hbank_use_d = hbank_use_d | hbank_bits(marks_s2.eop_prof.hbank);
    end
    if (marks_s3.eop && (marks_s3.eop_kind == KIND_HEADER)) begin
      hbank_use_d = hbank_use_d | hbank_bits(marks_s3.eop_prof.hbank);
    end
    if (front_rx_marks_q.eop && (front_rx_marks_q.eop_kind == KIND_HEADER)) begin
      hbank_use_d = hbank_use_d | hbank_bits(front_rx_marks_q.eop_prof.hbank);
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      front_regs_hbank_use_q <= '0;
    end else begin
      front_regs_hbank_use_q <= hbank_use_d;
    end
  end

  always_ff @(posedge clk) begin
    if (marks_s3.valid) begin
      front_rx_hard_q    <= hard_s3;
      front_rx_second_q  <= second_s3;
      front_rx_conf_q    <= conf_s3;
      front_rx_bitconf_q <= bitconf_kept_s3;
      front_rx_ers_q     <= ers_s3;
    end
  end

  // erasure runs of every payload block, from the output rows
  crs_rx_runs #(
      .BEAT_SYMS(BEAT_SYMS)
  ) u_runs (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_marks   (front_rx_marks_q),
      .in_ers     (front_rx_ers_q),
      .out_valid_q(front_ers_valid_q),
      .out_ilv_q  (front_ers_ilv_q),
      .out_cw_q   (front_ers_cw_q)
  );

endmodule
