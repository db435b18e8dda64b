module crs_regs_fv
  import crs_pkg::*;
(
    input logic clk,
    input logic dp_rst_edge_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,

    input logic          [      1:0] front_regs_hbank_use_q,
    input logic          [      1:0] hdr_regs_hbank_busy_q,
    input logic          [TAG_W-1:0] front_regs_cur_tag_q,
    input logic                      front_regs_pend_q,
    input logic          [TAG_W-1:0] enc_regs_cur_tag_q,
    input logic                      enc_regs_pend_q,
    input logic                      out_regs_evt_valid_q,
    input crs_rx_tuser_t             out_regs_evt_q
);

  localparam logic [APB_ADDR_W-1:0] AddrCommit = 14'h018;
  localparam int unsigned BeatSyms = 16;
  localparam crs_profile_t ResetProfile = '{
      ers_max: '0,
      ilv: '0,
      tag: '0,
      hbank: HBANK_NONE,
      soft_en: 1'b0,
      eta: '0,
      t: T_W'(16),
      k: N_W'(223),
      n: N_W'(255)
  };

  // depth rules of a commit
  function automatic logic depth_ok(input crs_profile_t prof);
    return (prof.ilv != '1) && ((BLK_W'(prof.n) << prof.ilv) <= BLK_W'(64 * BeatSyms));
  endfunction

  // erasures within the parity of a commit
  function automatic logic ers_ok(input crs_profile_t prof);
    return int'(prof.ers_max) <= 2 * int'(prof.t);
  endfunction

  logic rst_n;
  logic init_q = 1'b1;
  logic first_q = 1'b0;
  logic boot_q = 1'b0;

  // the reset pulse comes at the second edge after release
  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    first_q <= init_q;
    boot_q  <= first_q;
  end

  assign rst_n = !init_q;

  logic         apb_pready;
  logic         apb_pslverr;
  logic         front_commit;
  crs_profile_t front_prof;
  logic         enc_commit;
  crs_profile_t enc_prof;

  crs_regs #(
      .BEAT_SYMS    (BeatSyms),
      .N_MAX        (255),
      .ETA_MAX      (4),
      .GF_M         (8),
      .RESET_PROFILE(ResetProfile)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_edge_n              (rst_n),
      .dp_rst_edge_n           (dp_rst_edge_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (3'b000),
      .apb_prdata              (),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .regs_front_commit_q     (front_commit),
      .regs_front_prof_q       (front_prof),
      .regs_front_hbank_valid_q(),
      .regs_enc_commit_q       (enc_commit),
      .regs_enc_prof_q         (enc_prof),
      .regs_hdr_hbank_rows_q   (),
      .regs_hdr_hbank_desc_q   (),
      .regs_front_hbank_syms_q (),
      .front_regs_hbank_use_q  (front_regs_hbank_use_q),
      .hdr_regs_hbank_busy_q   (hdr_regs_hbank_busy_q),
      .front_regs_cur_tag_q    (front_regs_cur_tag_q),
      .front_regs_pend_q       (front_regs_pend_q),
      .enc_regs_cur_tag_q      (enc_regs_cur_tag_q),
      .enc_regs_pend_q         (enc_regs_pend_q),
      .out_regs_evt_valid_q    (out_regs_evt_valid_q),
      .out_regs_evt_q          (out_regs_evt_q),
      .irq                     ()
  );

  // accepted commit writes
  logic       commit_ok;
  logic [1:0] commit_bits;
  logic [1:0] commit_done_q;

  assign commit_ok = apb_psel && apb_penable && apb_pready && apb_pwrite &&
      apb_paddr == AddrCommit && !apb_pslverr;
  assign commit_bits = apb_pwdata[1:0] & {apb_pstrb[0], apb_pstrb[0]};

  always_ff @(posedge clk) begin
    if (init_q) commit_done_q <= '0;
    else commit_done_q <= commit_ok ? commit_bits : 2'b00;
  end

  crs_profile_t front_prof_q;
  crs_profile_t enc_prof_q;

  always_ff @(posedge clk) begin
    front_prof_q <= front_prof;
    enc_prof_q   <= enc_prof;
  end

  // committed tags as STATUS shows them while the datapaths are in reset
  logic             dp_reset_q;
  logic [TAG_W-1:0] enc_tag_q;

  always_ff @(posedge clk) begin
    dp_reset_q <= !dp_rst_edge_n;
    enc_tag_q  <= enc_prof_q.tag;
  end

  always_comb begin
    if (rst_n) begin
      assert (front_commit == (boot_q || commit_done_q[0]));
      assert (enc_commit == (boot_q || commit_done_q[1]));
      if (!boot_q && front_prof != front_prof_q) assert (front_commit);
      if (!boot_q && enc_prof != enc_prof_q) assert (enc_commit);
      if (!boot_q && front_commit) assert (depth_ok(front_prof));
      if (!boot_q && enc_commit) assert (depth_ok(enc_prof));
      if (!boot_q && front_commit) assert (ers_ok(front_prof));
      if (!boot_q && enc_commit) assert (ers_ok(enc_prof));
      if (dut.shadow_ok_q) assert (depth_ok(dut.shadow_q));
      if (dut.shadow_ok_q) assert (ers_ok(dut.shadow_q));
      if (!first_q && dp_reset_q)
        assert (dut.status_rd[17:0] == {2'b00, enc_tag_q, front_prof_q.tag});
    end
  end

endmodule
