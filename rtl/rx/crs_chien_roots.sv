module crs_chien_roots
  import crs_pkg::*;
#(
    parameter  int unsigned BEAT_SYMS  = 48,
    parameter  int unsigned TAG_BITS   = 2,
    parameter  int unsigned T_LIMIT    = T_MAX,
    // roots taken from the queue a cycle
    parameter  int unsigned PICKS      = 2,
    // roots given to the errata values a cycle, and the room that they wait in there
    parameter  int unsigned ROOTS      = 2,
    parameter  int unsigned ROOT_DEPTH = 32,
    parameter  int unsigned TAKEN_W    = 2,
    localparam int unsigned SplitW     = $clog2(BEAT_SYMS + 1),
    localparam int unsigned LaneW      = $clog2(BEAT_SYMS)
) (
    input logic clk,
    input logic rst_n,

    input logic                            in_ctx_wr,
    input logic [TAG_BITS-1:0]             in_ctx_tag,
    input logic [   ILV_W-1:0]             in_ctx_ilv,
    input logic [ ILV_MAX-1:0][QIDX_W-1:0] in_ctx_entry,
    input logic [ ILV_MAX-1:0][   T_W-1:0] in_ctx_deg,
    input logic [ ILV_MAX-1:0]             in_ctx_prefail,

    input logic                             in_live,
    input logic [   SplitW-1:0]             in_count,
    input logic [BEAT_SYMS-1:0][ LaneW-1:0] in_lane,
    input logic [   SplitW-1:0]             in_split,
    input logic                             in_close_end,
    input logic                             in_open,
    input logic [    ILV_W-1:0]             in_close_ilv,
    input logic [    ILV_W-1:0]             in_open_ilv,
    input logic [   SLOT_W-1:0]             in_close_phase,
    input logic [   SLOT_W-1:0]             in_open_phase,
    input logic [  ILV_MAX-1:0][   N_W-1:0] in_close_base,
    input logic [  ILV_MAX-1:0][   N_W-1:0] in_open_base,
    input logic [ TAG_BITS-1:0]             in_close_tag,
    input logic [ TAG_BITS-1:0]             in_open_tag,
    input logic [  ILV_MAX-1:0][SplitW-1:0] in_close_count,
    input logic [  ILV_MAX-1:0][SplitW-1:0] in_open_count,

    input logic [TAKEN_W-1:0] in_taken,

    output logic [ ROOTS-1:0]          out_root_valid_q,
    output logic [ ROOTS-1:0][N_W-1:0] out_root_offset_q,
    output logic                       out_root_end_q,
    output logic [QIDX_W-1:0]          out_end_entry_q,
    output logic                       out_end_fail_q
);

  localparam int unsigned Tags = 1 << TAG_BITS;
  localparam int unsigned RecMax = BEAT_SYMS;
  localparam int unsigned BankW = $clog2(RecMax);
  localparam int unsigned Banks = 1 << BankW;
  // the roots of two 4-way blocks, which is more than a line-rate burst leaves waiting
  localparam int unsigned BlockRootsW = $clog2(2 * ILV_MAX * T_LIMIT);
  localparam int unsigned DepthW = (BlockRootsW > BankW) ? BlockRootsW : BankW + 1;
  localparam int unsigned RowW = DepthW - BankW;
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned CountW = DepthW + 1;
  localparam int unsigned RootW = T_W + 1;
  localparam int unsigned EndDepth = Tags;
  localparam int unsigned EndPtrW = $clog2(EndDepth);
  localparam int unsigned EndCountW = EndPtrW + 1;
  localparam int unsigned LevelW = $clog2(ROOT_DEPTH + 1);
  localparam int unsigned SendW = $clog2(ROOTS + 1);

  if (ROOTS < 1 || ROOT_DEPTH < ROOTS || (1 << TAKEN_W) <= ROOTS) begin : g_param_check
    $error("crs_chien_roots: ROOTS must lie between 1 and ROOT_DEPTH");
  end

  typedef logic [RootW-1:0] root_count_t;

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic [N_W-1:0]      offset;
  } root_t;

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    root_count_t         roots;
  } end_t;

  typedef struct packed {
    logic [QIDX_W-1:0] entry;
    logic [T_W-1:0]    deg;
    logic              prefail;
  } ctx_t;

  // lane l of a block is symbol base[p] + l / I of the codeword in slot (p - r) mod I,
  // with p = l mod I
  root_t [Banks-1:0] record;

  always_comb begin
    logic [   ILV_W-1:0]          ilv;
    logic [  SLOT_W-1:0]          start_phase;
    logic [  SLOT_W-1:0]          mask;
    logic [  SLOT_W-1:0]          phase;
    logic [  SLOT_W-1:0]          slot;
    logic [TAG_BITS-1:0]          first_tag;
    logic [ ILV_MAX-1:0][N_W-1:0] base;
    record = '0;
    for (int unsigned index = 0; index < RecMax; index++) begin
      if (SplitW'(in_lane[index]) < in_split) begin
        ilv = in_close_ilv;
        start_phase = in_close_phase;
        first_tag = in_close_tag;
        base = in_close_base;
      end else begin
        ilv = in_open_ilv;
        start_phase = in_open_phase;
        first_tag = in_open_tag;
        base = in_open_base;
      end
      mask = SLOT_W'(ilv_depth(ilv) - 1'b1);
      phase = SLOT_W'(in_lane[index]) & mask;
      slot = (phase - start_phase) & mask;
      record[index].tag = first_tag + TAG_BITS'(slot);
      record[index].offset = base[phase] + N_W'(in_lane[index] >> ilv);
    end
  end

  // root queue, record i of a row going to position wr + i in bank (wr + i) mod Banks
  root_t [Rows-1:0][Banks-1:0] queue_q;
  logic [DepthW-1:0] wr_ptr_q;
  logic [DepthW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [SplitW-1:0] push_count;
  root_t [Banks-1:0] rotated;

  assign push_count = in_live ? in_count : '0;

  // barrel rotation by the low write position bits
  always_comb begin
    root_t [Banks-1:0] level_record;
    root_t [Banks-1:0] next_record;
    level_record = record;
    for (int unsigned level = 0; level < BankW; level++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (wr_ptr_q[level]) begin
          next_record[bank] = level_record[BankW'(bank-(1<<level))];
        end else begin
          next_record[bank] = level_record[bank];
        end
      end
      level_record = next_record;
    end
    rotated = level_record;
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [BankW-1:0] index;
      logic [ RowW-1:0] row;
      index = BankW'(bank) - wr_ptr_q[BankW-1:0];
      row   = wr_ptr_q[DepthW-1:BankW] + RowW'(BankW'(bank) < wr_ptr_q[BankW-1:0]);
      if (SplitW'(index) < push_count) begin
        queue_q[row][bank] <= rotated[bank];
      end
    end
  end

  // PICKS roots a cycle from the head
  logic  [ PICKS-1:0] pick;
  logic  [CountW-1:0] pick_count;
  logic  [ PICKS-1:0] land_valid_q;
  root_t [ PICKS-1:0] land_q;

  always_comb begin
    pick_count = '0;
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      pick[slot] = count_q > CountW'(slot);
      pick_count = pick_count + CountW'(pick[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      land_valid_q <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_q + DepthW'(push_count);
      rd_ptr_q     <= rd_ptr_q + DepthW'(pick_count);
      count_q      <= count_q + CountW'(push_count) - pick_count;
      land_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      logic [DepthW-1:0] position;
      position = rd_ptr_q + DepthW'(slot);
      if (pick[slot]) begin
        land_q[slot] <= queue_q[position[DepthW-1:BankW]][position[BankW-1:0]];
      end
    end
  end

  // codeword context by tag, slot c of a block at the block's first tag plus c
  ctx_t [Tags-1:0] ctx_q;
  logic [Tags-1:0] busy_q;

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      logic [TAG_BITS-1:0] tag;
      tag = in_ctx_tag + TAG_BITS'(slot);
      if (in_ctx_wr && (SLOT_W'(slot) <= SLOT_W'(ilv_depth(in_ctx_ilv) - 1'b1))) begin
        ctx_q[tag] <= '{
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
      close_roots[index] = open_roots_q[index] + RootW'(in_close_count[index]);
    end
    mask = SLOT_W'(ilv_depth(in_close_ilv) - 1'b1);
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      phase = (SLOT_W'(slot) + in_close_phase) & mask;
      end_in[slot] = '{tag: in_close_tag + TAG_BITS'(slot), roots: close_roots[phase]};
    end
    end_push_count = (in_live && in_close_end) ? EndCountW'(ilv_depth(in_close_ilv)) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_roots_q <= '0;
    end else if (in_live) begin
      for (int unsigned index = 0; index < ILV_MAX; index++) begin
        open_roots_q[index] <= in_open ? RootW'(in_open_count[index]) : close_roots[index];
      end
    end
  end

  // ended codewords, oldest first, a block's codewords in slot order
  end_t [EndDepth-1:0] end_q;
  logic [EndPtrW-1:0] end_wr_ptr_q;
  logic [EndPtrW-1:0] end_rd_ptr_q;
  logic [EndCountW-1:0] end_count_q;
  // verilator lint_off UNUSEDSIGNAL
  // ends leave in tag order, so the tag of the head is checked by the bound checker only
  end_t end_head;
  // verilator lint_on UNUSEDSIGNAL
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

  // roots land by tag in offset order, so the slot is the count so far
  logic [Tags-1:0][RootW-1:0] landed_q;
  logic [Tags-1:0][T_LIMIT-1:0][N_W-1:0] store_q;
  logic [PICKS-1:0][RootW-1:0] land_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      land_slot[slot] = landed_q[land_q[slot].tag];
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (land_valid_q[earlier] && (land_q[earlier].tag == land_q[slot].tag)) begin
          land_slot[slot] = land_slot[slot] + RootW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      if (land_valid_q[slot] && (land_slot[slot] < RootW'(T_LIMIT))) begin
        store_q[land_q[slot].tag][land_slot[slot][RootW-2:0]] <= land_q[slot].offset;
      end
    end
  end

  // Tags are taken in codeword order, so the oldest open codeword sends its roots as they land,
  // up to ROOTS a cycle while the errata queue has room, and closes with the end strobe once it
  // has ended. The room counts roots taken one cycle late, which only holds a send back.
  logic [TAG_BITS-1:0] send_tag_q;
  logic [TAG_BITS-1:0] send_tag;
  logic [   RootW-1:0] sent_q;
  logic [   RootW-1:0] send_avail;
  logic [  LevelW-1:0] level_q;
  logic [  LevelW-1:0] room;
  logic [   SendW-1:0] send_now;
  logic                send_end;
  ctx_t                send_ctx;

  assign send_tag = send_tag_q;
  assign send_ctx = ctx_q[send_tag];
  assign send_avail = landed_q[send_tag] - sent_q;
  assign room = LevelW'(ROOT_DEPTH) - level_q;

  always_comb begin
    send_now = '0;
    if (busy_q[send_tag]) begin
      send_now = (send_avail > RootW'(ROOTS)) ? SendW'(ROOTS) : SendW'(send_avail);
      if (LevelW'(send_now) > room) begin
        send_now = SendW'(room);
      end
    end
    send_end = (end_count_q != '0) && (sent_q + RootW'(send_now) == end_head.roots);
  end

  assign end_pop = send_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q           <= '0;
      send_tag_q       <= '0;
      level_q          <= '0;
      out_root_valid_q <= '0;
      out_root_end_q   <= 1'b0;
    end else begin
      sent_q <= send_end ? '0 : sent_q + RootW'(send_now);
      send_tag_q <= send_tag_q + TAG_BITS'(send_end);
      level_q <= level_q + LevelW'(send_now) - LevelW'(in_taken);
      for (int unsigned root = 0; root < ROOTS; root++) begin
        out_root_valid_q[root] <= SendW'(root) < send_now;
      end
      out_root_end_q <= send_end;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned root = 0; root < ROOTS; root++) begin
      logic [RootW-2:0] slot;
      slot = sent_q[RootW-2:0] + (RootW - 1)'(root);
      if (SendW'(root) < send_now) begin
        out_root_offset_q[root] <= store_q[send_tag][slot];
      end
    end
    if (send_end) begin
      out_end_entry_q <= send_ctx.entry;
      out_end_fail_q  <= send_ctx.prefail || (end_head.roots != RootW'(send_ctx.deg));
    end
  end

  // tag state, free again once the codeword's end strobe leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
      busy_q   <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        logic [RootW-1:0] landed;
        logic busy;
        landed = landed_q[tag];
        busy   = busy_q[tag];
        if (send_end && (send_tag == TAG_BITS'(tag))) begin
          landed = '0;
          busy   = 1'b0;
        end
        for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
          if (in_ctx_wr && (SLOT_W'(slot) <= SLOT_W'(ilv_depth(
                  in_ctx_ilv
              ) - 1'b1)) && (in_ctx_tag + TAG_BITS'(slot) == TAG_BITS'(tag))) begin
            busy = 1'b1;
          end
        end
        for (int unsigned slot = 0; slot < PICKS; slot++) begin
          if (land_valid_q[slot] && (land_q[slot].tag == TAG_BITS'(tag))) begin
            landed = landed + RootW'(1);
          end
        end
        landed_q[tag] <= landed;
        busy_q[tag]   <= busy;
      end
    end
  end

endmodule
