module crs_lrs_select
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned ETA_MAX   = 5,
    parameter  int unsigned SLOTS     = ILV_MAX,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M,
    localparam int unsigned ConfW     = BEAT_SYMS * CONF_W
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // only the depth of the start profile is needed, and no reject field
    input crs_marks_t                 front_lrs_marks_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [    SymsW-1:0] front_lrs_hard_q,
    input logic       [    SymsW-1:0] front_lrs_second_q,
    input logic       [    ConfW-1:0] front_lrs_conf_q,
    input logic       [BEAT_SYMS-1:0] front_lrs_ers_q,

    output logic                   lrs_chase_valid_q,
    output crs_lrs_t [ETA_MAX-1:0] lrs_chase_list_q,
    output crs_lrs_t [ETA_MAX-1:0] lrs_chase_clean_q,
    output logic     [ QIDX_W-1:0] lrs_chase_entry_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned Levels = 1 << CONF_W;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (W + GroupSize - 1) / GroupSize;
  localparam int unsigned LaneW = $clog2(W);
  localparam int unsigned RankW = $clog2(ETA_MAX + 1);
  localparam int unsigned LocalW = $clog2(GroupSize);
  localparam int unsigned TotalW = $clog2(GroupSize + 1);
  localparam int unsigned StartW = RankW + CONF_W;
  localparam logic [RankW-1:0] RankMax = RankW'(ETA_MAX);

  // range 0 is the block open when the row arrives, range 1 the one the row starts, and
  // each range holds one list per codeword slot
  localparam int unsigned Close = 0;
  localparam int unsigned Open = 1;
  localparam int unsigned Ranges = 2;
  localparam int unsigned Lists = Ranges * SLOTS;

  // every symbol enters the full list, unmarked ones the clean list as well
  localparam int unsigned Full = 0;
  localparam int unsigned Clean = 1;
  localparam int unsigned Kinds = 2;

  if (W > (1 << IDX_W) || ETA_MAX < 1 || GF_M > SYM_W_MAX || W % ILV_MAX != 0) begin : g_check
    $error("crs_lrs_select: unsupported parameters");
  end

  if (SLOTS < 1 || SLOTS > ILV_MAX || (SLOTS & (SLOTS - 1)) != 0) begin : g_slots_check
    $error("crs_lrs_select: unsupported slot count");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef logic [W-1:0] lanes_t;

  typedef struct packed {
    logic [N_W-1:0] offset;
    sym_t           hard;
    sym_t           second;
  } rec_t;

  typedef rec_t [ETA_MAX-1:0] list_t;

  function automatic logic [RankW-1:0] add_sat(input logic [RankW-1:0] a,
                                               input logic [TotalW-1:0] b);
    logic [TotalW:0] sum;
    sum = (TotalW + 1)'(a) + (TotalW + 1)'(b);
    return (sum > (TotalW + 1)'(ETA_MAX)) ? RankMax : RankW'(sum);
  endfunction

  // row decode, same framing rules as the syndrome unit
  logic   sop_s0;
  logic   eop_s0;
  logic   abort_s0;
  logic   short_s0;
  logic   start_s0;
  logic   close_s0;
  logic   emit_s0;
  logic   cont_s0;
  logic   open_q;
  lanes_t close_mask_s0;
  lanes_t open_mask_s0;

  assign sop_s0   = front_lrs_marks_q.sop && (front_lrs_marks_q.sop_kind == KIND_PAYLOAD);
  assign eop_s0   = front_lrs_marks_q.eop && (front_lrs_marks_q.eop_kind == KIND_PAYLOAD);
  assign abort_s0 = front_lrs_marks_q.abort && (front_lrs_marks_q.abort_kind == KIND_PAYLOAD);
  assign short_s0 = sop_s0 && eop_s0 && (front_lrs_marks_q.eop_idx >= front_lrs_marks_q.sop_idx);
  assign start_s0 = front_lrs_marks_q.valid && sop_s0 && !short_s0;
  assign close_s0 = eop_s0 && !short_s0;
  assign emit_s0  = front_lrs_marks_q.valid && close_s0 && open_q;
  assign cont_s0  = front_lrs_marks_q.valid && open_q && !close_s0 && !abort_s0;

  always_comb begin
    for (int unsigned lane = 0; lane < W; lane++) begin
      close_mask_s0[lane] = cont_s0 || (emit_s0 && (IDX_W'(lane) <= front_lrs_marks_q.eop_idx));
      open_mask_s0[lane]  = start_s0 && (IDX_W'(lane) >= front_lrs_marks_q.sop_idx);
    end
  end

  // depth and start phase r of each range, and the offset of lane 0 for every codeword slot
  logic [ ILV_W-1:0]          open_ilv;
  logic [SLOT_W-1:0]          open_phase;
  logic [ ILV_W-1:0]          ilv_q;
  logic [SLOT_W-1:0]          phase_q;
  logic [ SLOTS-1:0][N_W-1:0] base_q;
  logic [ SLOTS-1:0][N_W-1:0] open_base;
  logic [   N_W-1:0]          open_step;
  logic [   N_W-1:0]          close_step;

  assign open_ilv   = front_lrs_marks_q.sop_prof.ilv;
  assign open_phase = front_lrs_marks_q.sop_idx[SLOT_W-1:0] & ~(SLOT_W'('1) << open_ilv);
  assign open_step  = N_W'(W >> open_ilv);
  assign close_step = N_W'(W >> ilv_q);

  // symbol 0 of codeword c lies on lane s + c, in slot order from phase r
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [SLOT_W:0] sum;
      sum = (SLOT_W + 1)'(open_phase) + (SLOT_W + 1)'(slot);
      open_base[slot] = N_W'(0) - N_W'(front_lrs_marks_q.sop_idx >> open_ilv) -
          N_W'((sum >> open_ilv) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      ilv_q   <= '0;
      phase_q <= '0;
      base_q  <= '0;
    end else begin
      if (start_s0 || abort_s0 || (front_lrs_marks_q.valid && close_s0)) begin
        open_q <= start_s0;
      end
      if (start_s0) begin
        ilv_q   <= open_ilv;
        phase_q <= open_phase;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          base_q[slot] <= open_base[slot] + open_step;
        end
      end else if (cont_s0) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          base_q[slot] <= base_q[slot] + close_step;
        end
      end
    end
  end

  // lanes of each list: lane l belongs to slot (l - r) mod I
  lanes_t [Lists-1:0] list_mask_s0;

  always_comb begin
    for (int unsigned range = 0; range < Ranges; range++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        logic [ ILV_W-1:0] ilv;
        logic [SLOT_W-1:0] below;
        logic [SLOT_W-1:0] phase;
        ilv   = (range == Open) ? open_ilv : ilv_q;
        below = ~(SLOT_W'('1) << ilv);
        phase = (range == Open) ? open_phase : phase_q;
        for (int unsigned lane = 0; lane < W; lane++) begin
          list_mask_s0[range*SLOTS+slot][lane] =
              ((range == Open) ? open_mask_s0[lane] : close_mask_s0[lane]) &&
              (SLOT_W'(slot) <= below) &&
              ((SLOT_W'(lane) & below) == ((phase + SLOT_W'(slot)) & below));
        end
      end
    end
  end

  // stage 1: row registers
  logic                            live_s1;
  logic                            emit_s1;
  logic                            cont_s1;
  logic                            start_s1;
  logic   [QIDX_W-1:0]             entry_s1;
  logic   [ ILV_W-1:0]             emit_ilv_s1;
  logic   [Ranges-1:0][ ILV_W-1:0] ilv_s1;
  logic   [ Lists-1:0][   N_W-1:0] base_s1;
  lanes_t [ Lists-1:0]             mask_s1;
  logic   [     W-1:0][CONF_W-1:0] conf_s1;
  lanes_t                          ers_s1;
  sym_t   [     W-1:0]             hard_s1;
  sym_t   [     W-1:0]             second_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1  <= 1'b0;
      emit_s1  <= 1'b0;
      cont_s1  <= 1'b0;
      start_s1 <= 1'b0;
    end else begin
      live_s1  <= emit_s0 || cont_s0 || start_s0;
      emit_s1  <= emit_s0;
      cont_s1  <= cont_s0;
      start_s1 <= start_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_s0 || cont_s0 || start_s0) begin
      entry_s1      <= front_lrs_marks_q.eop_entry;
      emit_ilv_s1   <= ilv_q;
      ilv_s1[Close] <= ilv_q;
      ilv_s1[Open]  <= open_ilv;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        base_s1[Close*SLOTS+slot] <= base_q[slot];
        base_s1[Open*SLOTS+slot]  <= open_base[slot];
      end
      mask_s1   <= list_mask_s0;
      conf_s1   <= front_lrs_conf_q;
      ers_s1    <= front_lrs_ers_q;
      hard_s1   <= front_lrs_hard_q;
      second_s1 <= front_lrs_second_q;
    end
  end

  // stage 2: rank of each matching lane inside its group of eight, and group totals
  logic [Kinds-1:0][Lists-1:0][Levels-1:0][     W-1:0]             match_s1;
  logic [Kinds-1:0][Lists-1:0][Levels-1:0][     W-1:0][LocalW-1:0] local_s1;
  logic [Kinds-1:0][Lists-1:0][Levels-1:0][Groups-1:0][TotalW-1:0] total_s1;

  for (genvar kind = 0; kind < Kinds; kind++) begin : g_kind_count
    for (genvar list = 0; list < Lists; list++) begin : g_count
      always_comb begin
        for (int unsigned level = 0; level < Levels; level++) begin
          for (int unsigned lane = 0; lane < W; lane++) begin
            match_s1[kind][list][level][lane] = mask_s1[list][lane] &&
                (conf_s1[lane] == CONF_W'(level)) && ((kind == Full) || !ers_s1[lane]);
          end
          for (int unsigned group = 0; group < Groups; group++) begin
            logic [TotalW-1:0] count;
            count = '0;
            for (int unsigned slot = 0; slot < GroupSize; slot++) begin
              if (group * GroupSize + slot < W) begin
                local_s1[kind][list][level][group*GroupSize+slot] = LocalW'(count);
                count = count + TotalW'(match_s1[kind][list][level][group*GroupSize+slot]);
              end
            end
            total_s1[kind][list][level][group] = count;
          end
        end
      end
    end
  end

  logic                                                             live_s2;
  logic                                                             emit_s2;
  logic                                                             cont_s2;
  logic                                                             start_s2;
  logic [QIDX_W-1:0]                                                entry_s2;
  logic [ ILV_W-1:0]                                                emit_ilv_s2;
  logic [Ranges-1:0][ILV_W-1:0]                                     ilv_s2;
  logic [ Lists-1:0][  N_W-1:0]                                     base_s2;
  logic [ Kinds-1:0][Lists-1:0][Levels-1:0][     W-1:0]             match_s2;
  logic [ Kinds-1:0][Lists-1:0][Levels-1:0][     W-1:0][LocalW-1:0] local_s2;
  logic [ Kinds-1:0][Lists-1:0][Levels-1:0][Groups-1:0][TotalW-1:0] total_s2;
  sym_t [     W-1:0]                                                hard_s2;
  sym_t [     W-1:0]                                                second_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s2  <= 1'b0;
      emit_s2  <= 1'b0;
      cont_s2  <= 1'b0;
      start_s2 <= 1'b0;
    end else begin
      live_s2  <= live_s1;
      emit_s2  <= emit_s1;
      cont_s2  <= cont_s1;
      start_s2 <= start_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s1) begin
      entry_s2  <= entry_s1;
      emit_ilv_s2 <= emit_ilv_s1;
      ilv_s2    <= ilv_s1;
      base_s2   <= base_s1;
      match_s2  <= match_s1;
      local_s2  <= local_s1;
      total_s2  <= total_s1;
      hard_s2   <= hard_s1;
      second_s2 <= second_s1;
    end
  end

  // stage 3: rank in the row, saturated at ETA_MAX, and one select line per list slot
  logic [Kinds-1:0][Lists-1:0][Levels-1:0][ETA_MAX-1:0][W-1:0] select_s2;
  logic [Kinds-1:0][Lists-1:0][Levels-1:0][  RankW-1:0]        count_s2;

  for (genvar kind = 0; kind < Kinds; kind++) begin : g_kind_rank
    for (genvar list = 0; list < Lists; list++) begin : g_rank
      always_comb begin
        for (int unsigned level = 0; level < Levels; level++) begin
          logic [RankW-1:0] preceding;
          preceding = '0;
          for (int unsigned group = 0; group < Groups; group++) begin
            for (int unsigned slot = 0; slot < GroupSize; slot++) begin
              if (group * GroupSize + slot < W) begin
                logic [RankW-1:0] rank;
                rank =
                    add_sat(preceding, TotalW'(local_s2[kind][list][level][group*GroupSize+slot]));
                for (int unsigned pick = 0; pick < ETA_MAX; pick++) begin
                  select_s2[kind][list][level][pick][group*GroupSize+slot] =
                      match_s2[kind][list][level][group*GroupSize+slot] &&
                      (rank == RankW'(pick));
                end
              end
            end
            preceding = add_sat(preceding, total_s2[kind][list][level][group]);
          end
          count_s2[kind][list][level] = preceding;
        end
      end
    end
  end

  logic                                                         live_s3;
  logic                                                         emit_s3;
  logic                                                         cont_s3;
  logic                                                         start_s3;
  logic [QIDX_W-1:0]                                            entry_s3;
  logic [ ILV_W-1:0]                                            emit_ilv_s3;
  logic [Ranges-1:0][ILV_W-1:0]                                 ilv_s3;
  logic [ Lists-1:0][  N_W-1:0]                                 base_s3;
  logic [ Kinds-1:0][Lists-1:0][Levels-1:0][ETA_MAX-1:0][W-1:0] select_s3;
  logic [ Kinds-1:0][Lists-1:0][Levels-1:0][  RankW-1:0]        count_s3;
  sym_t [     W-1:0]                                            hard_s3;
  sym_t [     W-1:0]                                            second_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s3  <= 1'b0;
      emit_s3  <= 1'b0;
      cont_s3  <= 1'b0;
      start_s3 <= 1'b0;
    end else begin
      live_s3  <= live_s2;
      emit_s3  <= emit_s2;
      cont_s3  <= cont_s2;
      start_s3 <= start_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s2) begin
      entry_s3  <= entry_s2;
      emit_ilv_s3 <= emit_ilv_s2;
      ilv_s3    <= ilv_s2;
      base_s3   <= base_s2;
      select_s3 <= select_s2;
      count_s3  <= count_s2;
      hard_s3   <= hard_s2;
      second_s3 <= second_s2;
    end
  end

  // stage 4: candidate records of the row
  list_t [Kinds-1:0][Lists-1:0][Levels-1:0] cand_s3;

  for (genvar kind = 0; kind < Kinds; kind++) begin : g_kind_pick
    for (genvar list = 0; list < Lists; list++) begin : g_pick
      always_comb begin
        for (int unsigned level = 0; level < Levels; level++) begin
          for (int unsigned pick = 0; pick < ETA_MAX; pick++) begin
            logic [LaneW-1:0] lane_idx;
            sym_t hard;
            sym_t second;
            lane_idx = '0;
            hard = '0;
            second = '0;
            for (int unsigned lane = 0; lane < W; lane++) begin
              if (select_s3[kind][list][level][pick][lane]) begin
                lane_idx = lane_idx | LaneW'(lane);
                hard = hard | hard_s3[lane];
                second = second | second_s3[lane];
              end
            end
            cand_s3[kind][list][level][pick] = '{
                offset: base_s3[list] + N_W'(lane_idx >> ilv_s3[list/SLOTS]),
                hard: hard,
                second: second
            };
          end
        end
      end
    end
  end

  logic                                                 emit_s4;
  logic                                                 cont_s4;
  logic                                                 start_s4;
  logic  [QIDX_W-1:0]                                   entry_s4;
  logic  [ ILV_W-1:0]                                   emit_ilv_s4;
  list_t [ Kinds-1:0][Lists-1:0][Levels-1:0]            cand_s4;
  logic  [ Kinds-1:0][Lists-1:0][Levels-1:0][RankW-1:0] count_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s4  <= 1'b0;
      cont_s4  <= 1'b0;
      start_s4 <= 1'b0;
    end else begin
      emit_s4  <= emit_s3;
      cont_s4  <= cont_s3;
      start_s4 <= start_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s3) begin
      entry_s4 <= entry_s3;
      emit_ilv_s4 <= emit_ilv_s3;
      cand_s4 <= cand_s3;
      count_s4 <= count_s3;
    end
  end

  // stage 5: running lists of every codeword slot, the first ETA_MAX symbols of each level
  list_t [Kinds-1:0][SLOTS-1:0][Levels-1:0]            list_q;
  logic  [Kinds-1:0][SLOTS-1:0][Levels-1:0][RankW-1:0] list_count_q;
  list_t [Kinds-1:0][SLOTS-1:0][Levels-1:0]            merged;
  logic  [Kinds-1:0][SLOTS-1:0][Levels-1:0][RankW-1:0] merged_count;

  always_comb begin
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      for (int unsigned cw = 0; cw < SLOTS; cw++) begin
        for (int unsigned level = 0; level < Levels; level++) begin
          for (int unsigned slot = 0; slot < ETA_MAX; slot++) begin
            logic [RankW-1:0] index;
            index = RankW'(slot) - list_count_q[kind][cw][level];
            if (RankW'(slot) < list_count_q[kind][cw][level]) begin
              merged[kind][cw][level][slot] = list_q[kind][cw][level][slot];
            end else begin
              merged[kind][cw][level][slot] = cand_s4[kind][Close*SLOTS+cw][level][index];
            end
          end
          merged_count[kind][cw][level] = add_sat(list_count_q[kind][cw][level],
                                                  TotalW'(count_s4[kind][Close*SLOTS+cw][level]));
        end
      end
    end
  end

  // list contents matter only while a block is open, and a start reloads them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q <= '0;
    end else if (start_s4) begin
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        for (int unsigned cw = 0; cw < SLOTS; cw++) begin
          list_count_q[kind][cw] <= count_s4[kind][Open*SLOTS+cw];
        end
      end
    end else if (cont_s4) begin
      list_count_q <= merged_count;
    end
  end

  always_ff @(posedge clk) begin
    if (start_s4) begin
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        for (int unsigned cw = 0; cw < SLOTS; cw++) begin
          list_q[kind][cw] <= cand_s4[kind][Open*SLOTS+cw];
        end
      end
    end else if (cont_s4) begin
      list_q <= merged;
    end
  end

  logic                                                 emit_s5;
  logic  [QIDX_W-1:0]                                   entry_s5;
  logic  [ ILV_W-1:0]                                   emit_ilv_s5;
  list_t [ Kinds-1:0][SLOTS-1:0][Levels-1:0]            final_s5;
  logic  [ Kinds-1:0][SLOTS-1:0][Levels-1:0][RankW-1:0] final_count_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s5 <= 1'b0;
    end else begin
      emit_s5 <= emit_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_s4) begin
      entry_s5       <= entry_s4;
      emit_ilv_s5    <= emit_ilv_s4;
      final_s5       <= merged;
      final_count_s5 <= merged_count;
    end
  end

  // stage 6: one codeword a cycle, codeword 0 first, levels concatenated lowest first
  // Blocks end at least 11 I cycles apart, so the lists of a block are out before the next.
  logic              send_q;
  logic [SLOT_W-1:0] send_cw_q;
  logic [SLOT_W-1:0] send_last_q;
  logic [QIDX_W-1:0] send_entry_q;
  logic              send;
  logic [SLOT_W-1:0] send_cw;
  logic [SLOT_W-1:0] send_last;
  logic [QIDX_W-1:0] send_entry;

  assign send       = emit_s5 || send_q;
  assign send_cw    = emit_s5 ? '0 : send_cw_q;
  assign send_last  = emit_s5 ? ~(SLOT_W'('1) << emit_ilv_s5) : send_last_q;
  assign send_entry = emit_s5 ? entry_s5 : send_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q       <= 1'b0;
      send_cw_q    <= '0;
      send_last_q  <= '0;
      send_entry_q <= '0;
    end else begin
      send_q <= send && (send_cw != send_last);
      if (send) begin
        send_cw_q    <= send_cw + 1'b1;
        send_last_q  <= send_last;
        send_entry_q <= send_entry + 1'b1;
      end
    end
  end

  crs_lrs_t [Kinds-1:0][ETA_MAX-1:0] out_list;

  always_comb begin
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      logic [Levels-1:0][StartW-1:0] first;
      logic [StartW-1:0] sum;
      sum = '0;
      for (int unsigned level = 0; level < Levels; level++) begin
        first[level] = sum;
        sum = sum + StartW'(final_count_s5[kind][send_cw][level]);
      end
      out_list[kind] = '0;
      for (int unsigned slot = 0; slot < ETA_MAX; slot++) begin
        for (int unsigned level = 0; level < Levels; level++) begin
          logic [RankW-1:0] index;
          index = RankW'(StartW'(slot) - first[level]);
          if ((StartW'(slot) >= first[level]) &&
              (StartW'(slot) < first[level] + StartW'(final_count_s5[kind][send_cw][level]))) begin
            out_list[kind][slot] = '{
                offset: final_s5[kind][send_cw][level][index].offset,
                hard: SYM_W_MAX'(final_s5[kind][send_cw][level][index].hard),
                second: SYM_W_MAX'(final_s5[kind][send_cw][level][index].second),
                conf: CONF_W'(level)
            };
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrs_chase_valid_q <= 1'b0;
    end else begin
      lrs_chase_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      lrs_chase_list_q  <= out_list[Full];
      lrs_chase_clean_q <= out_list[Clean];
      lrs_chase_entry_q <= send_entry;
    end
  end

endmodule
