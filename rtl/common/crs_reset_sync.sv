module crs_reset_sync (
    input  logic clk,
    input  logic arst_n,
    output logic rst_n,
    output logic rst_edge_n
);

  logic sync_s1;
  logic sync_s2;
  logic edge_s3;

  // release synchronizer
  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_s1 <= 1'b0;
      sync_s2 <= 1'b0;
    end else begin
      sync_s1 <= 1'b1;
      sync_s2 <= sync_s1;
    end
  end

  // edge-aligned copy
  // No reset on this flop, which makes it assert on an edge as well. The clock
  // must run during reset for it to pick up the asserted state.
  always_ff @(posedge clk) begin
    edge_s3 <= sync_s2;
  end

  assign rst_n = sync_s2;
  assign rst_edge_n = edge_s3;

endmodule
