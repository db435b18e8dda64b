`timescale 1ps / 1ps

module crs_gates_reset_x;

  localparam int PeriodPs = 2083;
  localparam int ResetCycles = 8;
  localparam int SettleCycles = 8;
  localparam int WatchCycles = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  // Every port is wider than either build needs, so one bench serves both
  // netlists. The unused upper bits are dropped at the ports.
  logic          s_axis_rx_tvalid = 1'b0;
  logic [4095:0] s_axis_rx_tdata = '0;
  logic [  63:0] s_axis_rx_tuser = '0;
  logic          s_axis_tx_tvalid = 1'b0;
  logic [1023:0] s_axis_tx_tdata = '0;
  logic          m_axis_tx_tready = 1'b0;
  logic          apb_psel = 1'b0;
  logic          apb_penable = 1'b0;
  logic          apb_pwrite = 1'b0;
  logic [  13:0] apb_paddr = '0;
  logic [  31:0] apb_pwdata = '0;
  logic [   3:0] apb_pstrb = '0;
  logic [   2:0] apb_pprot = '0;

  wire s_axis_rx_tready;
  wire m_axis_rx_tvalid;
  wire s_axis_tx_tready;
  wire m_axis_tx_tvalid;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [1023:0] m_axis_rx_tdata;
  wire [ 127:0] m_axis_rx_tuser;
  wire [1023:0] m_axis_tx_tdata;
  wire [ 127:0] m_axis_tx_tuser;
  wire [  31:0] apb_prdata;

  crs_rsfec_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .presetn         (presetn),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .m_axis_rx_tvalid(m_axis_rx_tvalid),
      .m_axis_rx_tdata (m_axis_rx_tdata),
      .m_axis_rx_tuser (m_axis_rx_tuser),
      .s_axis_tx_tvalid(s_axis_tx_tvalid),
      .s_axis_tx_tready(s_axis_tx_tready),
      .s_axis_tx_tdata (s_axis_tx_tdata),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tuser (m_axis_tx_tuser),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq)
  );

  always #(PeriodPs / 2) clk = ~clk;

  wire [6:0] control = {
    s_axis_rx_tready, m_axis_rx_tvalid, s_axis_tx_tready, m_axis_tx_tvalid,
    apb_pready, apb_pslverr, irq
  };

  int unknown_cycles = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #(PeriodPs / 3);
    rst_n = 1'b1;
    presetn = 1'b1;
    $display("reset released at %0t ps", $time);

    repeat (SettleCycles) @(posedge clk);
    repeat (WatchCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          $display("unknown control output at %0t ps: s_axis_rx_tready %b m_axis_rx_tvalid %b ",
                   $time, s_axis_rx_tready, m_axis_rx_tvalid,
                   "s_axis_tx_tready %b m_axis_tx_tvalid %b apb_pready %b apb_pslverr %b irq %b",
                   s_axis_tx_tready, m_axis_tx_tvalid, apb_pready, apb_pslverr, irq);
        end
        unknown_cycles++;
      end
    end

    $display("control outputs after reset: s_axis_rx_tready %b m_axis_rx_tvalid %b ",
             s_axis_rx_tready, m_axis_rx_tvalid,
             "s_axis_tx_tready %b m_axis_tx_tvalid %b apb_pready %b apb_pslverr %b irq %b",
             s_axis_tx_tready, m_axis_tx_tvalid, apb_pready, apb_pslverr, irq);
    if (unknown_cycles != 0) begin
      $fatal(1, "FAIL: a control output was unknown in %0d of %0d cycles after reset",
             unknown_cycles, WatchCycles);
    end
    $display("PASS: every control output known in %0d cycles after reset", WatchCycles);
    $finish;
  end

endmodule
