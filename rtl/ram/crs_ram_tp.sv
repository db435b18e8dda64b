module crs_ram_tp #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk,

    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,

    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // behavioural model, a read of the word written in the same cycle is undefined
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem_q[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem_q[rd_addr];
  end

endmodule
