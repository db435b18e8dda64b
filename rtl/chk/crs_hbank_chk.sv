module crs_hbank_chk
  import crs_pkg::*;
#(
    parameter int unsigned CHECK_DEPTH = 4,
    parameter int unsigned HDR_ROWS    = HDR_ROWS_MAX,
    parameter int unsigned HDR_BITS    = HDR_BITS_MAX
) (
    input logic clk,
    input logic rst_edge_n,

    input logic hbank_sel,
    input logic hbank_wr,
    input logic hbank_in_use,
    input logic hbank_mapped,
    input logic hbank_refused,
    input logic hbank_valid_q,
    input logic content_wr,
    input logic ctrl_wr,
    input logic check_ok,
    input logic desc_wr,
    input logic hbank_hold,

    input logic            [HDR_ROWS-1:0][HDR_BITS-1:0] hbank_rows_q,
    input crs_hbank_desc_t                              hbank_desc_q
);

  // the edge copy of the reset comes out of the synchronizer one clock after
  // time zero, so its checks wait until it has been seen asserted
  // verilator lint_off PROCASSINIT
  logic edge_reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_edge_n && ($realtime > 0)) edge_reset_seen <= 1'b1;
  end

  // refused writes change nothing
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      hbank_sel && hbank_wr && hbank_in_use |-> hbank_refused || !hbank_mapped)
  else $error("write to a bank in use was accepted");

  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      hbank_refused |-> !content_wr && !ctrl_wr)
  else $error("refused write changed the bank");

  // a valid bank passed its check and keeps its contents
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen) $rose(
      hbank_valid_q
  ) |-> $past(
      ctrl_wr && check_ok
  ))
  else $error("bank became valid without passing the check");

  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen) hbank_valid_q && $past(
      hbank_valid_q
  ) |-> $stable(
      hbank_rows_q
  ) && $stable(
      hbank_desc_q
  ))
  else $error("contents of a valid bank changed");

  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen) hbank_valid_q |-> !content_wr)
  else $error("content write into a valid bank");

  // the check that sets valid covers every descriptor write before it
  for (genvar back = 1; back <= CHECK_DEPTH; back++) begin : g_check_age
    assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
        ctrl_wr |-> !$past(
        desc_wr, back
    ))
    else $error("control write used a check older than a descriptor write");
  end

  // a control write waits at most CHECK_DEPTH cycles
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      hbank_hold |-> ##[1:CHECK_DEPTH] !hbank_hold)
  else $error("control write held too long");

  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      hbank_hold |-> !ctrl_wr && !content_wr)
  else $error("held control write changed the bank");

endmodule

bind crs_hbank crs_hbank_chk #(
    .CHECK_DEPTH(CheckDepth),
    .HDR_ROWS   (HDR_ROWS),
    .HDR_BITS   (HDR_BITS)
) u_crs_hbank_chk (
    .clk          (clk),
    .rst_edge_n   (rst_edge_n),
    .hbank_sel    (hbank_sel),
    .hbank_wr     (hbank_wr),
    .hbank_in_use (hbank_in_use),
    .hbank_mapped (hbank_mapped),
    .hbank_refused(hbank_refused),
    .hbank_valid_q(hbank_valid_q),
    .content_wr   (content_wr),
    .ctrl_wr      (ctrl_wr),
    .check_ok     (check_ok),
    .desc_wr      (desc_wr),
    .hbank_hold   (hbank_hold),
    .hbank_rows_q (hbank_rows_q),
    .hbank_desc_q (hbank_desc_q)
);
