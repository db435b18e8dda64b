module crs_chien_roots
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned TAG_BITS  = 2,
    parameter  int unsigned T_LIMIT   = T_MAX,
    // roots taken from the queue a cycle, one inverter each
    parameter  int unsigned PICKS     = 2,
    localparam int unsigned SplitW    = $clog2(BEAT_SYMS + 1),
    localparam int unsigned LaneW     = $clog2(BEAT_SYMS)
) (
    input logic clk,
    input logic rst_n,

    input logic                            in_live,
    input logic [   SplitW-1:0]            in_count,
    input logic [BEAT_SYMS-1:0][ GF_M-1:0] in_omega,
    input logic [BEAT_SYMS-1:0][ GF_M-1:0] in_odd,
    input logic [BEAT_SYMS-1:0][LaneW-1:0] in_lane,
    input logic [   SplitW-1:0]            in_split,
    input logic [    ILV_W-1:0]            in_close_ilv,
    input logic [    ILV_W-1:0]            in_open_ilv,
    input logic [   SLOT_W-1:0]            in_close_phase,
    input logic [   SLOT_W-1:0]            in_open_phase,
    input logic [  ILV_MAX-1:0][  N_W-1:0] in_close_base,
    input logic [  ILV_MAX-1:0][  N_W-1:0] in_open_base,
    input logic [ TAG_BITS-1:0]            in_close_tag,
    input logic [ TAG_BITS-1:0]            in_open_tag,

    output logic [PICKS-1:0]               out_valid_q,
    output logic [PICKS-1:0][TAG_BITS-1:0] out_tag_q,
    output logic [PICKS-1:0][     N_W-1:0] out_offset_q,
    output logic [PICKS-1:0][    GF_M-1:0] out_value_q
);

  localparam int unsigned RecMax = BEAT_SYMS;
  localparam int unsigned BankW = $clog2(RecMax);
  localparam int unsigned Banks = 1 << BankW;
  // the roots of two 4-way blocks, which is more than a line-rate burst leaves waiting
  localparam int unsigned BlockRootsW = $clog2(2 * ILV_MAX * T_LIMIT);
  localparam int unsigned DepthW = (BlockRootsW > BankW) ? BlockRootsW : BankW + 1;
  localparam int unsigned RowW = DepthW - BankW;
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned CountW = DepthW + 1;
  localparam int unsigned InvLatency = GF_M - 1;

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic [N_W-1:0]      offset;
    logic [GF_M-1:0]     omega;
    logic [GF_M-1:0]     odd;
  } root_t;

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic [N_W-1:0]      offset;
    logic [GF_M-1:0]     omega;
  } side_t;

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
      record[index].omega = in_omega[index];
      record[index].odd = in_odd[index];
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
  logic  [ PICKS-1:0] pick_valid_q;
  root_t [ PICKS-1:0] pick_q;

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
      pick_valid_q <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_q + DepthW'(push_count);
      rd_ptr_q     <= rd_ptr_q + DepthW'(pick_count);
      count_q      <= count_q + CountW'(push_count) - pick_count;
      pick_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PICKS; slot++) begin
      logic [DepthW-1:0] position;
      position = rd_ptr_q + DepthW'(slot);
      if (pick[slot]) begin
        pick_q[slot] <= queue_q[position[DepthW-1:BankW]][position[BankW-1:0]];
      end
    end
  end

  // inverter pool, the rest of each root alongside
  logic [PICKS-1:0] inv_valid;
  logic [PICKS-1:0][GF_M-1:0] inv_value;
  logic [PICKS-1:0][InvLatency-2:0] side_valid_q;
  side_t [PICKS-1:0][InvLatency-1:0] side_q;

  for (genvar slot = 0; slot < PICKS; slot++) begin : g_pick
    crs_gf_inv #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY)
    ) u_inv (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (pick_valid_q[slot]),
        .in_a       (pick_q[slot].odd),
        .out_valid_q(inv_valid[slot]),
        .out_inv_q  (inv_value[slot])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_valid_q[slot] <= '0;
      end else begin
        side_valid_q[slot] <= {side_valid_q[slot][InvLatency-3:0], pick_valid_q[slot]};
      end
    end

    always_ff @(posedge clk) begin
      if (pick_valid_q[slot]) begin
        side_q[slot][0] <= '{
            tag: pick_q[slot].tag,
            offset: pick_q[slot].offset,
            omega: pick_q[slot].omega
        };
      end
      for (int unsigned stage = 1; stage < InvLatency; stage++) begin
        if (side_valid_q[slot][stage-1]) begin
          side_q[slot][stage] <= side_q[slot][stage-1];
        end
      end
    end

    // error value X^-FCR Omega(X^-1) / Lambda_odd(X^-1)
    always_ff @(posedge clk) begin
      if (inv_valid[slot]) begin
        out_tag_q[slot] <= side_q[slot][InvLatency-1].tag;
        out_offset_q[slot] <= side_q[slot][InvLatency-1].offset;
        out_value_q[slot] <= GF_M'(gf_mul(
            side_q[slot][InvLatency-1].omega, inv_value[slot], GF_M, GF_POLY
        ));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= inv_valid;
    end
  end

endmodule
