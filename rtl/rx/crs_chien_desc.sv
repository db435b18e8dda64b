module crs_chien_desc
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned TAG_BITS  = 2,
    parameter  int unsigned T_LIMIT   = T_MAX,
    parameter  int unsigned PICKS     = 2,
    localparam int unsigned SplitW    = $clog2(BEAT_SYMS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                    in_ctx_wr,
    input logic         [TAG_BITS-1:0]             in_ctx_tag,
    input logic         [   ILV_W-1:0]             in_ctx_ilv,
    input crs_profile_t [ ILV_MAX-1:0]             in_ctx_prof,
    input logic         [ ILV_MAX-1:0][QIDX_W-1:0] in_ctx_entry,
    input logic         [ ILV_MAX-1:0][   T_W-1:0] in_ctx_deg,
    input logic         [ ILV_MAX-1:0]             in_ctx_prefail,

    input logic                            in_row_live,
    input logic                            in_row_close_end,
    input logic                            in_row_open,
    input logic [   ILV_W-1:0]             in_row_close_ilv,
    input logic [  SLOT_W-1:0]             in_row_close_phase,
    input logic [TAG_BITS-1:0]             in_row_close_tag,
    input logic [ ILV_MAX-1:0][SplitW-1:0] in_row_close_count,
    input logic [ ILV_MAX-1:0][SplitW-1:0] in_row_open_count,

    input logic [PICKS-1:0]               in_valid,
    input logic [PICKS-1:0][TAG_BITS-1:0] in_tag,
    input logic [PICKS-1:0][     N_W-1:0] in_offset,
    input logic [PICKS-1:0][    GF_M-1:0] in_value,

    output logic                   out_valid_q,
    output logic      [QIDX_W-1:0] out_entry_q,
    output crs_desc_t              out_desc_q
);

  localparam int unsigned Tags = 1 << TAG_BITS;
  localparam int unsigned RootW = T_W + 1;
  // an ended codeword keeps its tag until it is written
  localparam int unsigned EndDepth = Tags;
  localparam int unsigned EndPtrW = $clog2(EndDepth);
  localparam int unsigned EndCountW = EndPtrW + 1;

  typedef logic [RootW-1:0] root_count_t;

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    root_count_t         roots;
  } end_t;

  typedef struct packed {
    crs_profile_t      prof;
    logic [QIDX_W-1:0] entry;
    logic [T_W-1:0]    deg;
    logic              prefail;
  } ctx_t;

  // codeword context by tag, slot c of a block at the block's first tag plus c
  ctx_t [Tags-1:0] ctx_q;

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      logic [TAG_BITS-1:0] tag;
      tag = in_ctx_tag + TAG_BITS'(slot);
      if (in_ctx_wr && (SLOT_W'(slot) <= SLOT_W'(ilv_depth(in_ctx_ilv) - 1'b1))) begin
        ctx_q[tag] <= '{
            prof: in_ctx_prof[slot],
            entry: in_ctx_entry[slot],
            deg: in_ctx_deg[slot],
            prefail: in_ctx_prefail[slot]
        };
      end
    end
  end

  // roots of the open block by lane phase
  root_count_t [ILV_MAX-1:0] open_roots_q;
  root_count_t [ILV_MAX-1:0] close_roots;
  logic [EndCountW-1:0] end_push_count;
  end_t [ILV_MAX-1:0] end_in;

  always_comb begin
    logic [SLOT_W-1:0] mask;
    logic [SLOT_W-1:0] phase;
    for (int unsigned index = 0; index < ILV_MAX; index++) begin
      close_roots[index] = open_roots_q[index] + RootW'(in_row_close_count[index]);
    end
    mask = SLOT_W'(ilv_depth(in_row_close_ilv) - 1'b1);
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      phase = (SLOT_W'(slot) + in_row_close_phase) & mask;
      end_in[slot] = '{tag: in_row_close_tag + TAG_BITS'(slot), roots: close_roots[phase]};
    end
    end_push_count = (in_row_live && in_row_close_end) ? EndCountW'(ilv_depth(in_row_close_ilv)) :
        '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_roots_q <= '0;
    end else if (in_row_live) begin
      for (int unsigned index = 0; index < ILV_MAX; index++) begin
        open_roots_q[index] <= in_row_open ? RootW'(in_row_open_count[index]) : close_roots[index];
      end
    end
  end

  // ended codewords, oldest first, a block's codewords in slot order
  end_t [EndDepth-1:0] end_q;
  logic [EndPtrW-1:0] end_wr_ptr_q;
  logic [EndPtrW-1:0] end_rd_ptr_q;
  logic [EndCountW-1:0] end_count_q;
  end_t end_head;
  logic end_pop;

  assign end_head = end_q[end_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wr_ptr_q <= '0;
      end_rd_ptr_q <= '0;
      end_count_q  <= '0;
    end else begin
      end_wr_ptr_q <= end_wr_ptr_q + EndPtrW'(end_push_count);
      end_rd_ptr_q <= end_rd_ptr_q + EndPtrW'(end_pop);
      end_count_q  <= end_count_q + end_push_count - EndCountW'(end_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (EndCountW'(slot) < end_push_count) begin
        end_q[end_wr_ptr_q+EndPtrW'(slot)] <= end_in[slot];
      end
    end
  end

  // corrections land in offset order, so the slot is the count so far
  logic [Tags-1:0][RootW-1:0] landed_q;
  logic [Tags-1:0] zero_q;
  crs_corr_t [Tags-1:0][T_LIMIT-1:0] corr_q;
  logic [PICKS-1:0][RootW-1:0] land_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      land_slot[slot] = landed_q[in_tag[slot]];
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (in_valid[earlier] && (in_tag[earlier] == in_tag[slot])) begin
          land_slot[slot] = land_slot[slot] + RootW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      if (in_valid[slot] && (land_slot[slot] < RootW'(T_LIMIT))) begin
        corr_q[in_tag[slot]][land_slot[slot][RootW-2:0]] <= '{
            offset: in_offset[slot],
            value: SYM_W_MAX'(in_value[slot])
        };
      end
    end
  end

  // emission once every root of the oldest ended codeword has landed
  logic emit;
  logic [TAG_BITS-1:0] emit_tag;
  ctx_t emit_ctx;
  logic emit_fail;
  crs_desc_t emit_desc;

  assign emit_tag = end_head.tag;
  assign emit_ctx = ctx_q[emit_tag];
  // Writes leave at most every other cycle, so the codewords of a block that complete
  // together do not crowd the queue's write port while it serves their fetches.
  assign emit = (end_count_q != '0) && (landed_q[emit_tag] == end_head.roots) && !out_valid_q;
  assign end_pop = emit;
  assign emit_fail = emit_ctx.prefail || (end_head.roots != RootW'(emit_ctx.deg)) ||
      zero_q[emit_tag];

  always_comb begin
    emit_desc = '0;
    emit_desc.prof = emit_ctx.prof;
    emit_desc.fail = emit_fail;
    if (!emit_fail) begin
      emit_desc.ncorr = CORR_CNT_W'(end_head.roots);
      for (int unsigned slot = 0; slot < T_LIMIT; slot++) begin
        if (RootW'(slot) < end_head.roots) begin
          emit_desc.corr[slot] = corr_q[emit_tag][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
      zero_q   <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        logic [RootW-1:0] landed;
        logic zero;
        landed = landed_q[tag];
        zero   = zero_q[tag];
        if (emit && (emit_tag == TAG_BITS'(tag))) begin
          landed = '0;
          zero   = 1'b0;
        end
        for (int unsigned slot = 0; slot < PICKS; slot++) begin
          if (in_valid[slot] && (in_tag[slot] == TAG_BITS'(tag))) begin
            landed = landed + RootW'(1);
            zero   = zero || (in_value[slot] == '0);
          end
        end
        landed_q[tag] <= landed;
        zero_q[tag]   <= zero;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_entry_q <= emit_ctx.entry;
      out_desc_q  <= emit_desc;
    end
  end

endmodule
