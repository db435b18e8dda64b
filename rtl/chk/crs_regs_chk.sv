// verilator lint_off SYNCASYNCNET
// the resets also disable assertions, which sample them on the clock
module crs_regs_chk
  import crs_pkg::*;
#(
    parameter int unsigned CNT_NUM   = 9,
    parameter int unsigned COUNT_W   = 32,
    parameter int unsigned IRQ_NUM   = 5,
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned T_LIMIT   = T_MAX,
    parameter int unsigned ILV_LIMIT = ILV_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,
    input logic dp_rst_edge_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    input logic         regs_front_commit_q,
    input crs_profile_t regs_front_prof_q,
    input logic         regs_enc_commit_q,
    input crs_profile_t regs_enc_prof_q,
    input logic         irq,

    input crs_profile_t                               shadow_q,
    input logic                                       boot_done_q,
    input logic         [   CNT_NUM-1:0]              cnt_clear,
    input logic         [   CNT_NUM-1:0][COUNT_W-1:0] cnt_now,
    input logic         [   IRQ_NUM-1:0]              irq_status_q,
    input logic         [   IRQ_NUM-1:0]              irq_enable_q,
    input logic         [APB_DATA_W-1:0]              status_rd
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  // the edge copy of the reset comes out of the synchronizer one clock after
  // time zero, so its checks wait until it has been seen asserted
  // verilator lint_off PROCASSINIT
  logic edge_reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_edge_n && ($realtime > 0)) edge_reset_seen <= 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] AddrCommit = 14'h018;

  logic                                       apb_done;
  logic                                       apb_held;
  logic                                       commit_write;
  logic                                       front_commit_done;
  logic                                       enc_commit_done;

  logic                                       apb_setup_prev;
  logic                                       apb_penable_prev;
  logic         [APB_ADDR_W-1:0]              apb_paddr_prev;
  logic                                       apb_pwrite_prev;
  logic         [APB_DATA_W-1:0]              apb_pwdata_prev;
  logic         [           3:0]              apb_pstrb_prev;
  logic                                       front_commit_prev;
  logic                                       enc_commit_prev;
  logic                                       boot_done_prev;
  crs_profile_t                               shadow_prev;
  crs_profile_t                               front_prof_prev;
  crs_profile_t                               enc_prof_prev;
  logic         [     TAG_W-1:0]              enc_tag_prev2;
  logic         [   CNT_NUM-1:0]              cnt_clear_prev;
  logic         [   CNT_NUM-1:0][COUNT_W-1:0] cnt_prev;

  assign apb_done = apb_psel && apb_penable && apb_pready;
  assign commit_write = apb_done && apb_pwrite && (apb_paddr == AddrCommit) && apb_pstrb[0]
      && !apb_pslverr;
  assign front_commit_done = commit_write && apb_pwdata[0];
  assign enc_commit_done = commit_write && apb_pwdata[1];

  // previous cycle
  always_ff @(posedge clk) begin
    apb_setup_prev <= apb_psel && !apb_penable;
    apb_penable_prev <= apb_penable;
    apb_paddr_prev <= apb_paddr;
    apb_pwrite_prev <= apb_pwrite;
    apb_pwdata_prev <= apb_pwdata;
    apb_pstrb_prev <= apb_pstrb;
    front_commit_prev <= front_commit_done;
    enc_commit_prev <= enc_commit_done;
    boot_done_prev <= boot_done_q;
    shadow_prev <= shadow_q;
    front_prof_prev <= regs_front_prof_q;
    enc_prof_prev <= regs_enc_prof_q;
    enc_tag_prev2 <= enc_prof_prev.tag;
    cnt_clear_prev <= cnt_clear;
    cnt_prev <= cnt_now;
  end

  assign apb_held = (apb_paddr == apb_paddr_prev) && (apb_pwrite == apb_pwrite_prev)
      && (!apb_pwrite || ((apb_pwdata == apb_pwdata_prev) && (apb_pstrb == apb_pstrb_prev)));

  // apb requester
  a_apb_enable_selected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_penable |-> apb_psel);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_penable && !apb_penable_prev |-> apb_setup_prev);

  a_apb_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable);

  a_apb_done_ends_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_done |=> !apb_penable);

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_psel && apb_penable |-> apb_held);

  // apb completer
  a_apb_not_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !apb_pready);

  a_apb_error_in_access :
  assert property (@(posedge clk) reset_seen && apb_pslverr |-> apb_done);

  // one pulse per accepted commit, and one after reset
  a_front_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      front_commit_done |=> regs_front_commit_q && (regs_front_prof_q == shadow_prev));

  a_enc_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      enc_commit_done |=> regs_enc_commit_q && (regs_enc_prof_q == shadow_prev));

  // STATUS while the datapaths are in rst_n
  a_status_in_datapath_reset :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      !dp_rst_edge_n |=> status_rd[17:0] == {2'b00, enc_tag_prev2, front_prof_prev.tag});

  // a committed block fits in 64 beats
  function automatic logic depth_ok(input crs_profile_t prof);
    return (prof.ilv != '1) && ((BLK_W'(prof.n) << prof.ilv) <= BLK_W'(64 * BEAT_SYMS));
  endfunction

  a_front_commit_depth :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      front_commit_done |=> depth_ok(
      regs_front_prof_q
  ));

  a_enc_commit_depth :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      enc_commit_done |=> depth_ok(
      regs_enc_prof_q
  ));

  // a build refuses what it cannot decode, and erasures beyond the parity
  function automatic logic limits_ok(input crs_profile_t prof);
    return (prof.t != '0) && (prof.t <= T_W'(T_LIMIT)) &&
        (ilv_depth(prof.ilv) <= (ILV_MAX + 1)'(ILV_LIMIT)) &&
        (int'(prof.ers_max) <= 2 * int'(prof.t));
  endfunction

  a_commit_over_limit_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_done && apb_pwrite && (apb_paddr == AddrCommit) && apb_pstrb[0] && (apb_pwdata[1:0] != '0)
      && !limits_ok(
      shadow_q
  ) |-> apb_pslverr);

  a_front_commit_limits :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      front_commit_done |=> limits_ok(
      regs_front_prof_q
  ));

  a_enc_commit_limits :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      enc_commit_done |=> limits_ok(
      regs_enc_prof_q
  ));

  a_front_pulse_cause :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      regs_front_commit_q |-> front_commit_prev || !boot_done_prev);

  a_enc_pulse_cause :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      regs_enc_commit_q |-> enc_commit_prev || !boot_done_prev);

  a_front_prof_hold :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      !regs_front_commit_q |-> regs_front_prof_q == front_prof_prev);

  a_enc_prof_hold :
  assert property (@(posedge clk) disable iff (!rst_edge_n || !edge_reset_seen)
      !regs_enc_commit_q |-> regs_enc_prof_q == enc_prof_prev);

  // counters fall only on a clear
  for (genvar cnt = 0; cnt < CNT_NUM; cnt++) begin : g_cnt
    a_cnt_no_decrease :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        cnt_now[cnt] < cnt_prev[cnt] |-> cnt_clear_prev[cnt]);
  end

  // cover points
  logic [CNT_NUM-1:0] cnt_full;

  for (genvar cnt = 0; cnt < CNT_NUM; cnt++) begin : g_cnt_full
    assign cnt_full[cnt] = &cnt_now[cnt];
  end

  cp_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |cnt_full);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      irq == |(irq_status_q & irq_enable_q));

endmodule

bind crs_regs crs_regs_chk #(
    .CNT_NUM  (CntNum),
    .COUNT_W  (CountW),
    .IRQ_NUM  (IrqNum),
    .BEAT_SYMS(BEAT_SYMS),
    .T_LIMIT  (T_LIMIT),
    .ILV_LIMIT(ILV_LIMIT)
) u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rst_edge_n         (rst_edge_n),
    .dp_rst_edge_n      (dp_rst_edge_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .regs_front_commit_q(regs_front_commit_q),
    .regs_front_prof_q  (regs_front_prof_q),
    .regs_enc_commit_q  (regs_enc_commit_q),
    .regs_enc_prof_q    (regs_enc_prof_q),
    .irq                (irq),
    .shadow_q           (shadow_q),
    .boot_done_q        (boot_done_q),
    .cnt_clear          (cnt_clear),
    .cnt_now            (cnt_now),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q),
    .status_rd          (status_rd)
);
// verilator lint_on SYNCASYNCNET
