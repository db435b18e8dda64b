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

  // Words are kept in a packed flop array with one write enable each, so
  // synthesis never infers a memory that would need a macro view. A read of
  // the word written in the same cycle returns its old contents.
  logic [DEPTH-1:0][WIDTH-1:0] word_q;
  logic [DEPTH-1:0]            word_wr_en;
  logic [WIDTH-1:0]            rd_data_q;

  // word writes
  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    assign word_wr_en[word] = wr_en && (wr_addr == AddrW'(word));

    always_ff @(posedge clk) begin
      if (word_wr_en[word]) begin
        word_q[word] <= wr_data;
      end
    end
  end

  // registered read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= word_q[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
