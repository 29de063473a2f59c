// Bound assertions of the root-port shim.
module pls_ioshim_chk
  import pls_pkg::*;
#(
    parameter  int unsigned HOLD_DEPTH = 16,
    localparam int unsigned HoldCountW = $clog2(HOLD_DEPTH + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    input logic      rp_in_p_valid,
    input logic      rp_in_p_ready,
    input pcie_tlp_t rp_in_p_flit,
    input logic      rp_in_np_valid,
    input logic      rp_in_np_ready,
    input pcie_tlp_t rp_in_np_flit,
    input logic      rp_in_cpl_valid,
    input logic      rp_in_cpl_ready,
    input pcie_tlp_t rp_in_cpl_flit,
    input logic      rp_out_p_valid,
    input logic      rp_out_p_ready,
    input pcie_tlp_t rp_out_p_flit,
    input logic      rp_out_np_valid,
    input logic      rp_out_np_ready,
    input pcie_tlp_t rp_out_np_flit,
    input logic      rp_out_cpl_valid,
    input logic      rp_out_cpl_ready,
    input pcie_tlp_t rp_out_cpl_flit,

    input logic      fb_req_valid,
    input logic      fb_req_ready,
    input fab_req_t  fb_req_flit,
    input logic      fb_rsp_valid,
    input logic      fb_rsp_ready,
    input fab_rsp_t  fb_rsp_flit,
    input logic      fb_din_valid,
    input logic      fb_din_ready,
    input fab_data_t fb_din_flit,
    input logic      fb_tgt_valid,
    input logic      fb_tgt_ready,
    input fab_req_t  fb_tgt_flit,
    input logic      fb_tgt_rsp_valid,
    input logic      fb_tgt_rsp_ready,
    input fab_rsp_t  fb_tgt_rsp_flit,
    input logic      fb_tgt_data_valid,
    input logic      fb_tgt_data_ready,
    input fab_data_t fb_tgt_data_flit,

    input logic stop,
    input logic flush,
    input logic ack,
    input logic flush_done,

    input logic                  settled,
    input logic                  debt,
    input logic                  posted_busy,
    input logic                  read_busy,
    input logic                  device_reads_busy,
    input logic                  posted_go,
    input logic                  read_go,
    input logic                  cpl_hit,
    input logic                  cpl_rmw,
    input logic                  cpl_stale,
    input logic                  cpl_waiting,
    input logic [HoldCountW-1:0] hold_stamp_count,
    input logic [HoldCountW-1:0] hold_data_count
);

  logic p_take;
  logic np_take;
  logic cpl_take;
  logic req_fire;
  logic rsp_fire;

  assign p_take   = rp_in_p_valid && rp_in_p_ready;
  assign np_take  = rp_in_np_valid && rp_in_np_ready;
  assign cpl_take = rp_in_cpl_valid && rp_in_cpl_ready;
  assign req_fire = fb_req_valid && fb_req_ready;
  assign rsp_fire = fb_rsp_valid && fb_rsp_ready;

  // HANDSHAKES OFFERED BY THE SHIM
  a_fb_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_req_valid && !fb_req_ready |=> fb_req_valid && $stable(
      fb_req_flit
  ));

  a_rp_out_p_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_out_p_valid && !rp_out_p_ready |=> rp_out_p_valid && $stable(
      rp_out_p_flit
  ));

  a_rp_out_np_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_out_np_valid && !rp_out_np_ready |=> rp_out_np_valid && $stable(
      rp_out_np_flit
  ));

  a_rp_out_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_out_cpl_valid && !rp_out_cpl_ready |=> rp_out_cpl_valid && $stable(
      rp_out_cpl_flit
  ));

  a_fb_tgt_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_tgt_rsp_valid && !fb_tgt_rsp_ready |=> fb_tgt_rsp_valid && $stable(
      fb_tgt_rsp_flit
  ));

  a_fb_tgt_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_tgt_data_valid && !fb_tgt_data_ready |=> fb_tgt_data_valid && $stable(
      fb_tgt_data_flit
  ));

  // HANDSHAKES OFFERED TO THE SHIM
  a_rp_in_p_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_in_p_valid && !rp_in_p_ready |=> rp_in_p_valid && $stable(
      rp_in_p_flit
  ));

  a_rp_in_np_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_in_np_valid && !rp_in_np_ready |=> rp_in_np_valid && $stable(
      rp_in_np_flit
  ));

  a_rp_in_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_in_cpl_valid && !rp_in_cpl_ready |=> rp_in_cpl_valid && $stable(
      rp_in_cpl_flit
  ));

  a_fb_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_rsp_valid && !fb_rsp_ready |=> fb_rsp_valid && $stable(
      fb_rsp_flit
  ));

  a_fb_din_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_din_valid && !fb_din_ready |=> fb_din_valid && $stable(
      fb_din_flit
  ));

  a_fb_tgt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_tgt_valid && !fb_tgt_ready |=> fb_tgt_valid && $stable(
      fb_tgt_flit
  ));

  // RESET
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!rp_in_p_ready && !rp_in_np_ready && !rp_in_cpl_ready && !fb_rsp_ready &&
              !fb_din_ready && !fb_tgt_ready && !rp_out_p_valid && !rp_out_np_valid &&
              !rp_out_cpl_valid && !fb_req_valid && !fb_tgt_rsp_valid && !fb_tgt_data_valid &&
              !ack && !flush_done);
    end
  end

  // FLITS
  a_fabric_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_req_valid |-> fb_req_flit.op inside {OpWriteUnique, OpReadShared} &&
      fb_req_flit.attr == AttrWriteBack && fb_req_flit.src == node);

  a_device_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_tgt_data_valid |-> fb_tgt_data_flit.kind == DataRead && fb_tgt_data_flit.src == node);

  a_debt_only_executor :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_tgt_data_valid && fb_tgt_data_flit.debt |-> is_rmw_node(
      fb_tgt_data_flit.dst
  ));

  // An outbound read is offered only once every earlier write has gone
  a_outbound_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(rp_out_p_valid && rp_out_np_valid));

  // HOLD BUFFER
  a_hold_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) hold_stamp_count == hold_data_count);

  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_take |-> hold_stamp_count < HoldCountW'(HOLD_DEPTH));

  a_hold_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) posted_go |-> hold_stamp_count != '0);

  // STOP AND FLUSH
  a_no_read_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !np_take && !read_go);

  a_posted_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_go && stop |-> (device_reads_busy && !ack) || cpl_waiting || (flush && debt));

  a_tags_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_go || read_go || (rp_out_np_valid && rp_out_np_ready) |-> settled);

  a_ack_needs_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> $past(stop));

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) ack && stop |=> ack);

  a_ack_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !stop |=> !ack);

  a_ack_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ack
  ) |-> settled && !posted_busy && !read_busy);

  a_debt_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !stop |=> !debt);

  a_flush_done_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> !flush_done);

  a_flush_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(flush_done) |-> !debt || !posted_busy);

  // ORDER SCOREBOARD
  // An independent record of posted writes in extended link order, checked
  // whenever a read or a completion is let through. The mark is the newest
  // stamp taken, extended and biased by MarkBias so that a stamp just behind
  // the first one offered still extends to a positive order.
  localparam int unsigned MarkBias = 1024;

  int unsigned               mark_q;
  logic                      mark_valid_q;
  int unsigned               held_q       [      $];
  int unsigned               tag_order_q  [NumTags];
  logic        [NumTags-1:0] tag_live_q;
  logic                      expect_debt_q[      $];

  function automatic int unsigned extended(stamp_t stamp);
    stamp_t offset;
    offset = stamp - stamp_t'(mark_q - MarkBias);
    return mark_q + int'($signed(offset));
  endfunction

  function automatic int unsigned newest(int unsigned mark, logic taken, stamp_t stamp);
    return (taken && extended(stamp) > mark) ? extended(stamp) : mark;
  endfunction

  function automatic logic posted_before(int unsigned order, logic in_flight_any);
    logic ahead;
    ahead = rp_in_p_valid && extended(rp_in_p_flit.stamp) < order;
    foreach (held_q[i]) begin
      ahead |= held_q[i] < order;
    end
    for (int t = 0; t < NumTags; t++) begin
      ahead |= tag_live_q[t] && (in_flight_any || tag_order_q[t] < order);
    end
    return ahead;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_q       <= MarkBias;
      tag_live_q   <= '0;
      held_q.delete();
      expect_debt_q.delete();
    end else begin
      if (!mark_valid_q && (rp_in_p_valid || rp_in_np_valid || rp_in_cpl_valid)) begin
        mark_valid_q <= 1'b1;
        if (rp_in_p_valid) begin
          mark_q <= MarkBias + 32'(rp_in_p_flit.stamp);
        end else if (rp_in_np_valid) begin
          mark_q <= MarkBias + 32'(rp_in_np_flit.stamp);
        end else begin
          mark_q <= MarkBias + 32'(rp_in_cpl_flit.stamp);
        end
      end

      if (np_take) begin
        a_read_after_writes : assert (!posted_before(extended(rp_in_np_flit.stamp), 1'b0));
      end

      if (cpl_take && cpl_hit && !cpl_stale) begin
        if (stop && cpl_rmw) begin
          expect_debt_q.push_back(posted_before(extended(rp_in_cpl_flit.stamp), 1'b0));
        end else begin
          a_completion_after_writes : assert (!posted_before(extended(rp_in_cpl_flit.stamp), stop));
          expect_debt_q.push_back(1'b0);
        end
      end

      if (fb_tgt_data_valid && fb_tgt_data_ready) begin
        a_debt_flag :
        assert (expect_debt_q.size() != 0 && fb_tgt_data_flit.debt == expect_debt_q[0]);
        if (expect_debt_q.size() != 0) begin
          void'(expect_debt_q.pop_front());
        end
      end

      if (p_take) begin
        held_q.push_back(extended(rp_in_p_flit.stamp));
      end
      if (req_fire && fb_req_flit.op == OpWriteUnique) begin
        a_posted_known : assert (held_q.size() != 0);
        if (held_q.size() != 0) begin
          tag_order_q[fb_req_flit.tag] <= held_q.pop_front();
          tag_live_q[fb_req_flit.tag]  <= 1'b1;
        end
      end
      if (rsp_fire && tag_live_q[fb_rsp_flit.tag]) begin
        tag_live_q[fb_rsp_flit.tag] <= 1'b0;
      end

      if (mark_valid_q) begin
        mark_q <= newest(
            newest(
                newest(mark_q, p_take, rp_in_p_flit.stamp), np_take, rp_in_np_flit.stamp
            ),
            cpl_take,
            rp_in_cpl_flit.stamp
        );
      end
    end
  end

  // COVERAGE
  c_ack :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ack));
  c_push_for_completion :
  cover property (@(posedge clk) disable iff (!rst_n) stop && cpl_waiting && posted_go);
  c_credit_forward :
  cover property (@(posedge clk) disable iff (!rst_n) stop && !cpl_waiting && !flush && posted_go);
  c_stale_executor_drop :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && cpl_stale && stop);
  c_debt :
  cover property (@(posedge clk) disable iff (!rst_n) fb_tgt_data_valid && fb_tgt_data_flit.debt);
  c_flush_push :
  cover property (@(posedge clk) disable iff (!rst_n) flush && posted_go);
  c_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) hold_stamp_count == HoldCountW'(HOLD_DEPTH));
  c_stale_completion :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && !cpl_hit);
  c_late_device_read :
  cover property (@(posedge clk) disable iff (!rst_n) ack && device_reads_busy);

  // Fields that the checks above do not read
  logic unused;
  assign unused = ^{rp_out_cpl_flit, fb_din_flit, fb_tgt_rsp_flit, rp_out_p_flit, rp_out_np_flit};

endmodule

bind pls_ioshim pls_ioshim_chk #(
    .HOLD_DEPTH(HOLD_DEPTH)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .node             (node),
    .rp_in_p_valid    (rp_in_p.valid),
    .rp_in_p_ready    (rp_in_p.ready),
    .rp_in_p_flit     (rp_in_p.flit),
    .rp_in_np_valid   (rp_in_np.valid),
    .rp_in_np_ready   (rp_in_np.ready),
    .rp_in_np_flit    (rp_in_np.flit),
    .rp_in_cpl_valid  (rp_in_cpl.valid),
    .rp_in_cpl_ready  (rp_in_cpl.ready),
    .rp_in_cpl_flit   (rp_in_cpl.flit),
    .rp_out_p_valid   (rp_out_p.valid),
    .rp_out_p_ready   (rp_out_p.ready),
    .rp_out_p_flit    (rp_out_p.flit),
    .rp_out_np_valid  (rp_out_np.valid),
    .rp_out_np_ready  (rp_out_np.ready),
    .rp_out_np_flit   (rp_out_np.flit),
    .rp_out_cpl_valid (rp_out_cpl.valid),
    .rp_out_cpl_ready (rp_out_cpl.ready),
    .rp_out_cpl_flit  (rp_out_cpl.flit),
    .fb_req_valid     (fb_req.valid),
    .fb_req_ready     (fb_req.ready),
    .fb_req_flit      (fb_req.flit),
    .fb_rsp_valid     (fb_rsp.valid),
    .fb_rsp_ready     (fb_rsp.ready),
    .fb_rsp_flit      (fb_rsp.flit),
    .fb_din_valid     (fb_din.valid),
    .fb_din_ready     (fb_din.ready),
    .fb_din_flit      (fb_din.flit),
    .fb_tgt_valid     (fb_tgt.valid),
    .fb_tgt_ready     (fb_tgt.ready),
    .fb_tgt_flit      (fb_tgt.flit),
    .fb_tgt_rsp_valid (fb_tgt_rsp.valid),
    .fb_tgt_rsp_ready (fb_tgt_rsp.ready),
    .fb_tgt_rsp_flit  (fb_tgt_rsp.flit),
    .fb_tgt_data_valid(fb_tgt_data.valid),
    .fb_tgt_data_ready(fb_tgt_data.ready),
    .fb_tgt_data_flit (fb_tgt_data.flit),
    .stop             (stop.stop),
    .flush            (stop.flush),
    .ack              (stop.ack),
    .flush_done       (stop.flush_done),
    .settled          (settled),
    .debt             (debt_q),
    .posted_busy      (posted_busy_q != '0),
    .read_busy        (read_busy_q != '0),
    .device_reads_busy(device_reads_busy),
    .posted_go        (posted_go),
    .read_go          (read_go),
    .cpl_hit          (cpl_hit),
    .cpl_rmw          (cpl_rmw),
    .cpl_stale        (cpl_stale),
    .cpl_waiting      (cpl_waiting),
    .hold_stamp_count (hold_stamp_count),
    .hold_data_count  (hold_data_count)
);
