module crs_rx_out_chk
  import crs_pkg::*;
#(
    parameter int unsigned GF_M      = 10,
    parameter int unsigned BEAT_SYMS = 48
) (
    input logic clk,
    input logic rst_n,

    input logic                                            m_axis_rx_tvalid,
    input logic          [BEAT_SYMS*GF_M-1:0]              m_axis_rx_tdata,
    input crs_rx_tuser_t                                   m_axis_rx_tuser,
    input logic                                            queue_out_fetch_valid_q,
    input logic                                            arrive_set,
    input logic          [        SLOT_W-1:0]              arrive_slot,
    input logic          [               1:0][ILV_MAX-1:0] pend_got_q,
    input logic                                            take_due_s4,
    input logic                                            take_s4,
    input logic          [       ILV_MAX-1:0]              new_got_s4,
    input logic          [         ILV_W-1:0]              new_ilv_s4
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  crs_rx_tuser_t user;
  logic          start_mark;

  assign user = m_axis_rx_tuser;
  assign start_mark = user.sop || user.rej;

  // descriptors of a block
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_out_fetch_valid_q |-> !pend_got_q[arrive_set][arrive_slot])
  else $error("fetched descriptor overwrites one that waits for its start row");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_due_s4 |-> take_s4)
  else $error("fetched block does not meet its start row");

  for (genvar slot = 0; slot < ILV_MAX; slot++) begin : g_block
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        take_s4 |-> new_got_s4[slot] == (slot < ilv_depth(
        new_ilv_s4
    )))
    else $error("start row meets %0d descriptors of a block", $countones(new_got_s4));
  end

  // status slots above the block's depth
  for (genvar slot = 1; slot < ILV_MAX; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot >= ilv_depth(
        user.eop_ilv
    ) |-> user.eop_slot[slot-1] == '0)
    else $error("status of codeword %0d beyond the block", slot);
  end

  // erasure flags, of payload codewords of the block only
  for (genvar slot = 0; slot < ILV_MAX; slot++) begin : g_ers
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !user.eop || (user.eop_kind == KIND_HEADER) || (slot >= ilv_depth(
        user.eop_ilv
    )) |-> user.eop_ers[slot] == '0)
    else $error("erasure flags of codeword %0d without a payload end", slot);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(user.eop_ers[slot].used && user.eop_ers[slot].drop))
    else $error("erasures of codeword %0d both used and dropped", slot);

    cp_ers_used :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        m_axis_rx_tvalid && user.eop_ers[slot].used);

    cp_ers_drop :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        m_axis_rx_tvalid && user.eop_ers[slot].drop);
  end

  // marks of one beat
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(user.sop && user.rej))
  else $error("beat holds both a start and a rejected strobe");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      user.nodata |-> !start_mark && !user.eop && user.abort)
  else $error("beat without symbols carries marks other than abort");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !m_axis_rx_tvalid |-> user == '0)
  else $error("tuser not zero without tvalid");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.nodata |-> m_axis_rx_tdata == '0)
  else $error("beat without symbols carries data");

  // mark fields
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !start_mark |-> user.sop_idx == '0 && user.sop_kind == KIND_PAYLOAD && user.sop_tag == '0)
  else $error("start fields without a start");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !user.abort |-> user.abort_kind == KIND_PAYLOAD && user.abort_tag == '0 &&
      user.abort_ilv == '0)
  else $error("abort fields without an abort");

  // end status only with an end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !user.eop |-> user.eop_idx == '0 && user.eop_kind == KIND_PAYLOAD && user.eop_tag == '0 &&
      user.corr_cnt == '0 && !user.uncorr && !user.rescued && !user.timeout && !user.lowconf &&
      !user.overrun && user.eop_ilv == '0 && user.eop_ers == '0)
  else $error("end status without an end");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      user.eop_kind == KIND_HEADER |-> user.eop_ilv == '0)
  else $error("header ends as a block");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(user.uncorr && user.rescued))
  else $error("codeword both uncorrectable and rescued");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      user.overrun |-> user.corr_cnt == '0 && !user.uncorr && !user.rescued && !user.timeout)
  else $error("overrun codeword carries a decode status");

  // cover points
  cp_abort_nodata :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.nodata && user.abort);

  cp_soft_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.eop && user.timeout);

  cp_block_end :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.eop && user.eop_ilv == 2'd2);

  cp_ers_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.uncorr && (user.eop_ers[0] != '0));

  cp_ers_rescued :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.rescued && (user.eop_ers[0] != '0));

  cp_ers_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.timeout && (user.eop_ers[0] != '0));

  cp_mark_err :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.mark_err);

  // more corrections applied than an errors-only decode with flips can give
  cp_many_corrections :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.eop && (user.eop_kind == KIND_PAYLOAD) &&
      (int'(user.corr_cnt) > T_MAX + ETA_MAX_ALL));

  cp_many_corrections_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.eop && (int'(user.eop_slot[ILV_MAX-2].corr_cnt) > T_MAX + ETA_MAX_ALL));

  cp_block_abort :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_axis_rx_tvalid && user.abort && user.abort_ilv != '0);

endmodule

bind crs_rx_out crs_rx_out_chk #(
    .GF_M     (GF_M),
    .BEAT_SYMS(BEAT_SYMS)
) u_crs_rx_out_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .m_axis_rx_tvalid       (m_axis_rx_tvalid),
    .m_axis_rx_tdata        (m_axis_rx_tdata),
    .m_axis_rx_tuser        (m_axis_rx_tuser),
    .queue_out_fetch_valid_q(queue_out_fetch_valid_q),
    .arrive_set             (arrive_set),
    .arrive_slot            (arrive_slot),
    .pend_got_q             (pend_got_q),
    .take_due_s4            (take_due_q[0]),
    .take_s4                (take_s4),
    .new_got_s4             (new_got_s4),
    .new_ilv_s4             (new_ilv_s4)
);
