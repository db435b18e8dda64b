module crs_ers_queue_chk
  import crs_pkg::*;
#(
    parameter int unsigned ILV_LIMIT = ILV_MAX,
    parameter int unsigned AddrW     = 3
) (
    input logic              clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic              in_syn_valid,
    input logic              in_runs_valid,
    input logic [ ILV_W-1:0] in_runs_ilv,
    input logic              pop,
    input logic [   AddrW:0] queue_wr_q,
    input logic [   AddrW:0] queue_rd_q,
    input logic [ ILV_MAX:0] push_count,
    input logic [QIDX_W-1:0] head_entry,
    input logic [QIDX_W-1:0] hold_entry
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned Depth = 1 << AddrW;
  localparam int unsigned GapW = $clog2(CW_MIN_CYCLES + 1);

  logic [ AddrW:0] fill;
  logic [GapW-1:0] gap;

  assign fill = queue_wr_q - queue_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= GapW'(CW_MIN_CYCLES);
    end else if (in_syn_valid) begin
      gap <= '0;
    end else if (gap != GapW'(CW_MIN_CYCLES)) begin
      gap <= gap + GapW'(1);
    end
  end

  // inputs
  a_syn_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_syn_valid |-> gap >= GapW'(CW_MIN_CYCLES - 1));

  a_runs_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_runs_valid |-> 32'(ilv_depth(
      in_runs_ilv
  )) <= ILV_LIMIT);

  // pairing
  a_runs_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> fill != '0);

  a_entry_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pop && (fill != '0) |-> head_entry == hold_entry);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_runs_valid |-> 32'(fill) + 32'(push_count) <= Depth + 32'(pop));

endmodule

bind crs_ers_queue crs_ers_queue_chk #(
    .ILV_LIMIT(ILV_LIMIT),
    .AddrW    (AddrW)
) u_crs_ers_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_syn_valid (in_syn_valid),
    .in_runs_valid(in_runs_valid),
    .in_runs_ilv  (in_runs_ilv),
    .pop          (pop),
    .queue_wr_q   (queue_wr_q),
    .queue_rd_q   (queue_rd_q),
    .push_count   (push_count),
    .head_entry   (head.entry),
    .hold_entry   (hold_ctx_q.entry)
);
