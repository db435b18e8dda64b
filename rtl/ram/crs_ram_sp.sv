module crs_ram_sp #(
    parameter  int unsigned DEPTH = 512,
    parameter  int unsigned WIDTH = 1024,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef CRS_ASAP7_MACROS

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned Banks = DEPTH / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadW = Columns * MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  if (DEPTH % MacroDepth != 0) begin : g_depth_check
    $error("crs_ram_sp: DEPTH must be a multiple of 256 with CRS_ASAP7_MACROS");
  end

  logic [ PadW-1:0]           wdata_pad;
  logic [Banks-1:0][PadW-1:0] bank_rdata;
  logic [Banks-1:0]           bank_en;
  logic [BankW-1:0]           bank_sel;
  logic                       read_q;
  logic [WIDTH-1:0]           read_data;
  logic [WIDTH-1:0]           hold_q;

  assign wdata_pad = PadW'(wdata);

  if (Banks > 1) begin : g_bank_sel
    assign bank_sel = addr[AddrW-1:MacroAddrW];
  end else begin : g_one_bank
    assign bank_sel = '0;
  end

  // macro array
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_en[bank] = en && (bank_sel == BankW'(bank));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (bank_en[bank]),
          .we_in  (we),
          .addr_in(addr[MacroAddrW-1:0]),
          .wd_in  (wdata_pad[column*MacroWidth+:MacroWidth]),
          .rd_out (bank_rdata[bank][column*MacroWidth+:MacroWidth])
      );
    end
  end

  // read hold
  // The macro output is undefined after a cycle without a read, so the last
  // read word is kept in flops to give the same hold as the behavioural model.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= en && !we;
    end
  end

  if (Banks > 1) begin : g_read_mux
    logic [BankW-1:0] read_bank_q;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_bank_q <= bank_sel;
      end
    end

    assign read_data = bank_rdata[read_bank_q][WIDTH-1:0];
  end else begin : g_read_direct
    assign read_data = bank_rdata[0][WIDTH-1:0];
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      hold_q <= read_data;
    end
  end

  assign rdata = read_q ? read_data : hold_q;

`else

  logic [WIDTH-1:0] mem          [DEPTH];
  logic [WIDTH-1:0] rdata_q;
  logic             unused_rst_n;

  // the model holds no control state
  assign unused_rst_n = rst_n;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
