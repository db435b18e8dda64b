module crs_chase
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M       = 10,
    parameter  int unsigned BEAT_SYMS  = 48,
    parameter  int unsigned N_MAX      = 1023,
    parameter  int unsigned ETA_MAX    = 5,
    parameter  int unsigned GF_POLY    = 32'h409,
    parameter  int unsigned FCR        = 1,
    parameter  int unsigned LANES      = 8,
    parameter  int unsigned PAR        = PAR_MAX,
    parameter  int unsigned FIFO_DEPTH = 32,
    parameter  int unsigned CONTEXTS   = 4,
    localparam int unsigned ConfW      = BEAT_SYMS * CONF_W
) (
    input logic clk,
    input logic rst_n,

    input logic                             ers_chase_valid_q,
    input logic         [PAR-1:0][GF_M-1:0] ers_chase_forney_q,
    input logic         [  PAR:0][GF_M-1:0] ers_chase_gamma_q,
    input crs_ers_ctx_t                     ers_chase_ctx_q,

    input logic                   lrs_chase_valid_q,
    input crs_lrs_t [ETA_MAX-1:0] lrs_chase_list_q,
    input crs_lrs_t [ETA_MAX-1:0] lrs_chase_clean_q,
    input logic     [ QIDX_W-1:0] lrs_chase_entry_q,

    input logic                   chien_chase_valid_q,
    input logic      [QIDX_W-1:0] chien_chase_entry_q,
    // verilator lint_off UNUSEDSIGNAL
    // only the failure flag of the hard result is needed
    input crs_desc_t              chien_chase_desc_q,
    // verilator lint_on UNUSEDSIGNAL

    output logic                                 chase_delay_rd_valid,
    output logic          [ROW_W-1:0]            chase_delay_rd_row,
    input  logic                                 delay_chase_rd_ready_q,
    input  logic                                 delay_chase_rd_valid_q,
    input  logic          [      1:0][ConfW-1:0] delay_chase_rd_conf_q,
    input  crs_row_side_t [      1:0]            delay_chase_rd_side_q,

    output logic                    chase_queue_claim_valid_q,
    output logic       [QIDX_W-1:0] chase_queue_claim_entry_q,
    output logic                    chase_queue_merge_valid_q,
    output crs_merge_t              chase_queue_merge_q,
    input  logic                    queue_chase_merge_ack_q,
    input  logic                    queue_chase_merge_drop_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned CtxW = $clog2(CONTEXTS);
  localparam int unsigned CntW = CtxW + 1;
  localparam int unsigned BaseW = N_W + 1;
  localparam int unsigned Words = (N_MAX + W - 1) / W;
  localparam int unsigned WordW = $clog2(Words + 1);
  localparam int unsigned FifoPtrW = $clog2(FIFO_DEPTH);
  localparam int unsigned FifoCountW = FifoPtrW + 1;

  if (N_MAX + W > (1 << BaseW) || W > (1 << IDX_W) || GF_M > SYM_W_MAX ||
      ETA_MAX > ETA_MAX_ALL || ETA_MAX < 1) begin : g_check
    $error("crs_chase: unsupported parameters");
  end

  // PAR / 2 must be even, because the error values take the odd part of the locator from
  // term PAR / 2 - 1.
  if (PAR < 4 || PAR > PAR_MAX || PAR % 4 != 0) begin : g_par_check
    $error("crs_chase: PAR must be a multiple of 4 between 4 and PAR_MAX");
  end

  // queue pointers and context slots wrap on their own
  if (FIFO_DEPTH < 2 || (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0 ||
      CONTEXTS < 2 || (CONTEXTS & (CONTEXTS - 1)) != 0) begin : g_depth_check
    $error("crs_chase: FIFO_DEPTH and CONTEXTS must be powers of two");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [PAR-1:0] syn_t;
  typedef sym_t [PAR:0] gamma_t;
  typedef syn_t [ETA_MAX-1:0] contrib_t;

  typedef struct packed {
    crs_ers_ctx_t ctx;
    gamma_t       gamma;
    syn_t         syn;
  } syn_entry_t;

  typedef struct packed {
    logic [QIDX_W-1:0]      entry;
    crs_lrs_t [ETA_MAX-1:0] clean;
    crs_lrs_t [ETA_MAX-1:0] list;
  } lrs_entry_t;

  // Forney syndromes and lists wait for their hard result
  logic                           syn_fifo_push;
  logic                           lrs_fifo_push;
  logic                           fifo_pop;
  logic          [  FifoPtrW-1:0] syn_wr_ptr_q;
  logic          [  FifoPtrW-1:0] lrs_wr_ptr_q;
  logic          [  FifoPtrW-1:0] rd_ptr_q;
  logic          [FifoCountW-1:0] syn_count_q;
  logic          [FifoCountW-1:0] lrs_count_q;
  syn_entry_t                     syn_head;
  // verilator lint_off UNUSEDSIGNAL
  // the entry is compared by the bound checker only
  lrs_entry_t                     lrs_head;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // the entry of a hard result comes from the root search
  crs_hard_ctx_t                  head_ctx;
  // verilator lint_on UNUSEDSIGNAL
  crs_lrs_t      [   ETA_MAX-1:0] head_list;

  assign syn_fifo_push = ers_chase_valid_q;
  assign lrs_fifo_push = lrs_chase_valid_q;
  assign fifo_pop = chien_chase_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_wr_ptr_q <= '0;
      lrs_wr_ptr_q <= '0;
      rd_ptr_q     <= '0;
      syn_count_q  <= '0;
      lrs_count_q  <= '0;
    end else begin
      if (syn_fifo_push) begin
        syn_wr_ptr_q <= syn_wr_ptr_q + 1'b1;
      end
      if (lrs_fifo_push) begin
        lrs_wr_ptr_q <= lrs_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      syn_count_q <= syn_count_q + FifoCountW'(syn_fifo_push) - FifoCountW'(fifo_pop);
      lrs_count_q <= lrs_count_q + FifoCountW'(lrs_fifo_push) - FifoCountW'(fifo_pop);
    end
  end

  crs_ram_tp #(
      .WIDTH($bits(syn_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_syn_fifo (
      .clk    (clk),
      .wr_en  (syn_fifo_push),
      .wr_addr(syn_wr_ptr_q),
      .wr_data({ers_chase_ctx_q, ers_chase_gamma_q, ers_chase_forney_q}),
      .rd_en  (fifo_pop),
      .rd_addr(rd_ptr_q),
      .rd_data(syn_head)
  );

  crs_ram_tp #(
      .WIDTH($bits(lrs_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_lrs_fifo (
      .clk    (clk),
      .wr_en  (lrs_fifo_push),
      .wr_addr(lrs_wr_ptr_q),
      .wr_data({lrs_chase_entry_q, lrs_chase_clean_q, lrs_chase_list_q}),
      .rd_en  (fifo_pop),
      .rd_addr(rd_ptr_q),
      .rd_data(lrs_head)
  );

  // a codeword that uses its erasures never flips a marked symbol
  assign head_ctx  = syn_head.ctx.hard;
  assign head_list = syn_head.ctx.flags.used ? lrs_head.clean : lrs_head.list;

  // hard result: claim every eligible failure, start a context when one is free
  logic              hard_valid_s1;
  logic              hard_fail_s1;
  logic [QIDX_W-1:0] hard_entry_s1;
  logic              eligible_s1;
  logic              alloc;
  // verilator lint_off UNUSEDSIGNAL
  // counted by the bound checker only
  logic              drop;
  // verilator lint_on UNUSEDSIGNAL
  logic [  CntW-1:0] alloc_cnt_q;
  logic [  CntW-1:0] pre_cnt_q;
  logic [  CntW-1:0] lane_cnt_q;
  logic [  CntW-1:0] done_cnt_q;
  logic [  CntW-1:0] closed_cnt_q;
  logic [  CntW-1:0] fill_cnt_q;
  logic [  CntW-1:0] busy;
  logic              win_done;

  assign busy = alloc_cnt_q - done_cnt_q;
  assign eligible_s1 = hard_valid_s1 && hard_fail_s1 && head_ctx.prof.soft_en &&
      (head_ctx.prof.eta != '0);
  assign alloc = eligible_s1 && (busy != CntW'(CONTEXTS));
  assign drop = eligible_s1 && (busy == CntW'(CONTEXTS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_valid_s1 <= 1'b0;
    end else begin
      hard_valid_s1 <= chien_chase_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (chien_chase_valid_q) begin
      hard_fail_s1  <= chien_chase_desc_q.fail;
      hard_entry_s1 <= chien_chase_entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_queue_claim_valid_q <= 1'b0;
      chase_queue_claim_entry_q <= '0;
    end else begin
      chase_queue_claim_valid_q <= eligible_s1;
      if (eligible_s1) begin
        chase_queue_claim_entry_q <= hard_entry_s1;
      end
    end
  end

  // context slots, used in order
  logic [CtxW-1:0] alloc_slot;
  logic [CtxW-1:0] pre_slot;
  logic [CtxW-1:0] fill_slot;

  assign alloc_slot = alloc_cnt_q[CtxW-1:0];
  assign pre_slot   = pre_cnt_q[CtxW-1:0];
  assign fill_slot  = fill_cnt_q[CtxW-1:0];

  crs_profile_t [CONTEXTS-1:0]                            ctx_prof_q;
  logic         [CONTEXTS-1:0][   QIDX_W-1:0]             ctx_entry_q;
  logic         [CONTEXTS-1:0][    ROW_W-1:0]             ctx_start_row_q;
  logic         [CONTEXTS-1:0][   SLOT_W-1:0]             ctx_codeword_q;
  logic         [CONTEXTS-1:0][  ETA_MAX-1:0][   N_W-1:0] ctx_offset_q;
  sym_t         [CONTEXTS-1:0][  ETA_MAX-1:0]             ctx_delta_q;
  logic         [CONTEXTS-1:0][  ETA_MAX-1:0][CONF_W-1:0] ctx_conf_q;
  logic         [CONTEXTS-1:0][  ETA_MAX-1:0][ BaseW-1:0] ctx_pos;
  logic         [CONTEXTS-1:0][    WordW-1:0]             ctx_words_q;
  logic         [CONTEXTS-1:0][    IDX_W-1:0]             ctx_last_lane_q;
  logic         [CONTEXTS-1:0]                            ctx_stored_q;
  logic         [CONTEXTS-1:0]                            ctx_ok_q;
  logic         [CONTEXTS-1:0][  ETA_MAX-1:0]             ctx_pattern_q;
  syn_t         [CONTEXTS-1:0]                            ctx_syn_q;
  gamma_t       [CONTEXTS-1:0]                            ctx_gamma_q;
  crs_ers_ctx_t [CONTEXTS-1:0]                            ctx_ers_q;
  logic         [CONTEXTS-1:0][ERS_CNT_W-1:0]             ctx_rho;
  crs_ers_run_t [CONTEXTS-1:0][ ERS_RUNS-1:0]             ctx_runs;
  contrib_t     [CONTEXTS-1:0]                            ctx_contrib_q;
  logic         [CONTEXTS-1:0][      T_W-1:0]             ctx_t;
  logic         [CONTEXTS-1:0][    ETA_W-1:0]             ctx_eta;
  logic         [CONTEXTS-1:0][    ILV_W-1:0]             ctx_ilv;

  always_comb begin
    for (int unsigned slot = 0; slot < CONTEXTS; slot++) begin
      ctx_t[slot] = ctx_prof_q[slot].t;
      ctx_eta[slot] = ctx_prof_q[slot].eta;
      ctx_ilv[slot] = ctx_prof_q[slot].ilv;
      ctx_rho[slot] = ctx_ers_q[slot].ers.rho;
      ctx_runs[slot] = ctx_ers_q[slot].ers.runs;
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        ctx_pos[slot][lrs] = BaseW'(ctx_offset_q[slot][lrs]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ctx_prof_q[alloc_slot]      <= head_ctx.prof;
      ctx_entry_q[alloc_slot]     <= hard_entry_s1;
      ctx_start_row_q[alloc_slot] <= head_ctx.start_row;
      ctx_codeword_q[alloc_slot]  <= head_ctx.slot;
      ctx_ers_q[alloc_slot]       <= syn_head.ctx;
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        ctx_offset_q[alloc_slot][lrs] <= head_list[lrs].offset;
        ctx_delta_q[alloc_slot][lrs]  <= GF_M'(head_list[lrs].hard ^ head_list[lrs].second);
        ctx_conf_q[alloc_slot][lrs]   <= head_list[lrs].conf;
      end
    end
  end

  // words of the codeword in the store and the lane of its last symbol, the cycle after allocation
  logic            span_valid_q;
  logic [CtxW-1:0] span_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= 1'b0;
      span_slot_q  <= '0;
    end else begin
      span_valid_q <= alloc;
      if (alloc) begin
        span_slot_q <= alloc_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (span_valid_q) begin
      for (int unsigned word = 0; word < Words; word++) begin
        if (ctx_prof_q[span_slot_q].n > N_W'(word * W)) begin
          ctx_words_q[span_slot_q]     <= WordW'(word + 1);
          ctx_last_lane_q[span_slot_q] <= IDX_W'(ctx_prof_q[span_slot_q].n - N_W'(word * W + 1));
        end
      end
    end
  end

  // block copies: the contexts of a block are filled together once its last hard result is in
  logic [    CntW-1:0] fill_pending;
  logic                block_end_s1;
  logic                fill_busy_q;
  logic                fill_start;
  logic                fill_done;
  logic [CONTEXTS-1:0] fill_group;
  logic [    CntW-1:0] fill_group_cnt;
  logic [CONTEXTS-1:0] fill_ctx_q;
  logic [    CntW-1:0] fill_count_q;
  logic                reader_busy;

  assign block_end_s1 = hard_valid_s1 && (head_ctx.slot == ~(SLOT_W'('1) << head_ctx.prof.ilv));
  assign fill_pending = closed_cnt_q - fill_cnt_q;
  assign fill_start   = !fill_busy_q && !reader_busy && (fill_pending != '0);

  always_comb begin
    logic run;
    run = 1'b1;
    fill_group = '0;
    fill_group_cnt = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      logic [CtxW-1:0] slot;
      slot = fill_slot + CtxW'(index);
      run = run && (CntW'(index) < fill_pending) &&
          (ctx_start_row_q[slot] == ctx_start_row_q[fill_slot]);
      if (run) begin
        fill_group[slot] = 1'b1;
        fill_group_cnt   = fill_group_cnt + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_cnt_q <= '0;
      fill_cnt_q   <= '0;
      fill_busy_q  <= 1'b0;
      fill_ctx_q   <= '0;
      fill_count_q <= '0;
      ctx_stored_q <= '0;
    end else begin
      if (block_end_s1) begin
        closed_cnt_q <= alloc_cnt_q + CntW'(alloc);
      end
      if (fill_start) begin
        fill_busy_q  <= 1'b1;
        fill_ctx_q   <= fill_group;
        fill_count_q <= fill_group_cnt;
      end else if (fill_done) begin
        fill_busy_q <= 1'b0;
        fill_cnt_q  <= fill_cnt_q + fill_count_q;
      end
      for (int unsigned slot = 0; slot < CONTEXTS; slot++) begin
        if (alloc && (alloc_slot == CtxW'(slot))) begin
          ctx_stored_q[slot] <= 1'b0;
        end else if (fill_done && fill_ctx_q[slot]) begin
          ctx_stored_q[slot] <= 1'b1;
        end
      end
    end
  end

  // block rows from the delay buffer
  logic             row_valid;
  logic             row_first;
  logic             row_last;
  logic [ConfW-1:0] row_conf;
  logic [    W-1:0] row_mask;
  logic [IDX_W-1:0] row_sop_idx;

  crs_chase_rows #(
      .BEAT_SYMS(W)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_start         (fill_start),
      .in_row           (ctx_start_row_q[fill_slot]),
      .out_busy         (reader_busy),
      .out_rd_valid_q   (chase_delay_rd_valid),
      .out_rd_row_q     (chase_delay_rd_row),
      .in_rd_ready      (delay_chase_rd_ready_q),
      .in_rd_valid      (delay_chase_rd_valid_q),
      .in_rd_conf       (delay_chase_rd_conf_q),
      .in_rd_side       (delay_chase_rd_side_q),
      .out_row_valid_q  (row_valid),
      .out_row_first_q  (row_first),
      .out_row_last_q   (row_last),
      .out_row_conf_q   (row_conf),
      .out_row_mask_q   (row_mask),
      .out_row_sop_idx_q(row_sop_idx)
  );

  // confidence store, filled from the rows and read by the lane passes
  logic             pass_req;
  logic             pass_grant;
  logic [ CtxW-1:0] pass_slot;
  logic             store_busy;
  logic             pass_row_valid;
  logic             pass_row_first;
  logic             pass_row_last;
  logic [ConfW-1:0] pass_row_conf;
  logic [    W-1:0] pass_row_mask;
  logic [BaseW-1:0] pass_row_base;

  assign pass_grant = pass_req && !store_busy;

  crs_chase_store #(
      .BEAT_SYMS(W),
      .N_MAX    (N_MAX),
      .CTXS     (CONTEXTS)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_fill_ctx      (fill_ctx_q),
      .in_ctx_codeword  (ctx_codeword_q),
      .in_ctx_ilv       (ctx_ilv),
      .in_row_valid     (row_valid),
      .in_row_first     (row_first),
      .in_row_last      (row_last),
      .in_row_conf      (row_conf),
      .in_row_mask      (row_mask),
      .in_row_sop_idx   (row_sop_idx),
      .out_fill_done_q  (fill_done),
      .in_pass_start    (pass_grant),
      .in_pass_ctx      (pass_slot),
      .in_pass_rows     (ctx_words_q[pass_slot]),
      .in_pass_last_lane(ctx_last_lane_q[pass_slot]),
      .out_pass_busy    (store_busy),
      .out_row_valid_q  (pass_row_valid),
      .out_row_first_q  (pass_row_first),
      .out_row_last_q   (pass_row_last),
      .out_row_conf_q   (pass_row_conf),
      .out_row_mask_q   (pass_row_mask),
      .out_row_base_q   (pass_row_base)
  );

  // scaled Forney syndromes, erasure locator and flip contributions, from the allocation on
  localparam int unsigned PreColW = $clog2(PAR + 1);
  localparam int unsigned SynColW = $clog2(PAR);

  logic               pre_busy_q;
  logic               pre_start;
  logic               pre_col_valid;
  logic [PreColW-1:0] pre_col;
  sym_t               pre_syn;
  sym_t               pre_gamma;
  sym_t [ETA_MAX-1:0] pre_contrib;
  logic               pre_done;

  assign pre_start = !pre_busy_q && (pre_cnt_q != alloc_cnt_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_busy_q <= 1'b0;
      pre_cnt_q  <= '0;
    end else if (pre_start) begin
      pre_busy_q <= 1'b1;
    end else if (pre_done) begin
      pre_busy_q <= 1'b0;
      pre_cnt_q  <= pre_cnt_q + 1'b1;
    end
  end

  crs_chase_pre #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .FCR    (FCR),
      .ETA_MAX(ETA_MAX),
      .PAR    (PAR)
  ) u_pre (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_start       (pre_start),
      .in_n           (ctx_prof_q[pre_slot].n),
      .in_offset      (ctx_offset_q[pre_slot]),
      .in_delta       (ctx_delta_q[pre_slot]),
      .in_syn         (ctx_syn_q[pre_slot]),
      .in_gamma       (ctx_gamma_q[pre_slot]),
      .out_col_valid_q(pre_col_valid),
      .out_col_q      (pre_col),
      .out_syn_q      (pre_syn),
      .out_gamma_q    (pre_gamma),
      .out_contrib_q  (pre_contrib),
      .out_done_q     (pre_done)
  );

  // T and Gamma as they come at allocation, replaced column by column by T' and Gamma'
  always_ff @(posedge clk) begin
    if (alloc) begin
      ctx_syn_q[alloc_slot]   <= syn_head.syn;
      ctx_gamma_q[alloc_slot] <= syn_head.gamma;
    end
    if (pre_col_valid) begin
      ctx_gamma_q[pre_slot][pre_col] <= pre_gamma;
      if (pre_col < PreColW'(PAR)) begin
        ctx_syn_q[pre_slot][SynColW'(pre_col)] <= pre_syn;
        for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
          ctx_contrib_q[pre_slot][lrs][SynColW'(pre_col)] <= pre_contrib[lrs];
        end
      end
    end
  end

  // test patterns on the solver lanes
  logic [   CtxW-1:0] issue_slot;
  logic               lanes_done;
  logic [   CtxW-1:0] lanes_done_slot;
  logic               lanes_done_ok;
  logic [ETA_MAX-1:0] lanes_done_pattern;

  crs_chase_lanes #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .BEAT_SYMS(W),
      .ETA_MAX  (ETA_MAX),
      .CTXS     (CONTEXTS),
      .LANES    (LANES),
      .PAR      (PAR)
  ) u_lanes (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_pre_cnt        (pre_cnt_q),
      .out_issue_slot    (issue_slot),
      .in_issue_syn      (ctx_syn_q[issue_slot]),
      .in_issue_contrib  (ctx_contrib_q[issue_slot]),
      .in_ctx_t          (ctx_t),
      .in_ctx_rho        (ctx_rho),
      .in_ctx_runs       (ctx_runs),
      .in_ctx_eta        (ctx_eta),
      .in_ctx_pos        (ctx_pos),
      .in_ctx_conf       (ctx_conf_q),
      .in_ctx_stored     (ctx_stored_q),
      .out_pass_req      (pass_req),
      .in_pass_grant     (pass_grant),
      .out_pass_slot     (pass_slot),
      .in_row_valid      (pass_row_valid),
      .in_row_first      (pass_row_first),
      .in_row_last       (pass_row_last),
      .in_row_conf       (pass_row_conf),
      .in_row_mask       (pass_row_mask),
      .in_row_base       (pass_row_base),
      .out_done_q        (lanes_done),
      .out_done_slot_q   (lanes_done_slot),
      .out_done_ok_q     (lanes_done_ok),
      .out_done_pattern_q(lanes_done_pattern)
  );

  always_ff @(posedge clk) begin
    if (lanes_done) begin
      ctx_ok_q[lanes_done_slot]      <= lanes_done_ok;
      ctx_pattern_q[lanes_done_slot] <= lanes_done_pattern;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_cnt_q <= '0;
    end else if (lanes_done) begin
      lane_cnt_q <= lane_cnt_q + 1'b1;
    end
  end

  // winner, error values, check and merge
  logic [CtxW-1:0] front_slot;

  crs_chase_win #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .BEAT_SYMS(W),
      .ETA_MAX  (ETA_MAX),
      .FCR      (FCR),
      .ROWS_W   (WordW),
      .CTXS     (CONTEXTS),
      .PAR      (PAR)
  ) u_win (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_lane_cnt      (lane_cnt_q),
      .out_front_slot   (front_slot),
      .in_ok            (ctx_ok_q[front_slot]),
      .in_pattern       (ctx_pattern_q[front_slot]),
      .in_syn           (ctx_syn_q[front_slot]),
      .in_contrib       (ctx_contrib_q[front_slot]),
      .in_t             (ctx_t[front_slot]),
      .in_last_lane     (ctx_last_lane_q[front_slot]),
      .in_rows          (ctx_words_q[front_slot]),
      .in_pos           (ctx_pos[front_slot]),
      .in_delta         (ctx_delta_q[front_slot]),
      .in_gamma         (ctx_gamma_q[front_slot]),
      .in_ers           (ctx_ers_q[front_slot]),
      .in_ctx_syn       (ctx_syn_q),
      .in_ctx_gamma     (ctx_gamma_q),
      .in_ctx_ers       (ctx_ers_q),
      .in_ctx_t         (ctx_t),
      .in_ctx_prof      (ctx_prof_q),
      .in_ctx_entry     (ctx_entry_q),
      .out_merge_valid_q(chase_queue_merge_valid_q),
      .out_merge_q      (chase_queue_merge_q),
      .in_merge_ack     (queue_chase_merge_ack_q),
      .in_merge_drop    (queue_chase_merge_drop_q),
      .out_done         (win_done)
  );

  // context accounting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cnt_q <= '0;
      done_cnt_q  <= '0;
    end else begin
      if (alloc) begin
        alloc_cnt_q <= alloc_cnt_q + 1'b1;
      end
      if (win_done) begin
        done_cnt_q <= done_cnt_q + 1'b1;
      end
    end
  end

endmodule
