// Bound assertions of the cluster port shim.
module pls_cshim_chk
  import pls_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      cl_req_valid,
    input logic      cl_req_ready,
    input fab_req_t  cl_req_flit,
    input logic      cl_wb_valid,
    input logic      cl_wb_ready,
    input fab_req_t  cl_wb_flit,
    input logic      cl_snprsp_valid,
    input logic      cl_snprsp_ready,
    input logic      cl_dout_valid,
    input logic      cl_dout_ready,
    input logic      cl_snp_valid,
    input logic      cl_snp_ready,
    input fab_snp_t  cl_snp_flit,
    input logic      cl_rsp_valid,
    input logic      cl_rsp_ready,
    input fab_rsp_t  cl_rsp_flit,
    input logic      cl_din_valid,
    input logic      cl_din_ready,
    input fab_data_t cl_din_flit,

    input logic      fb_req_valid,
    input logic      fb_req_ready,
    input fab_req_t  fb_req_flit,
    input logic      fb_wb_valid,
    input logic      fb_wb_ready,
    input fab_req_t  fb_wb_flit,
    input logic      fb_snprsp_valid,
    input logic      fb_snprsp_ready,
    input fab_rsp_t  fb_snprsp_flit,
    input logic      fb_dout_valid,
    input logic      fb_dout_ready,
    input fab_data_t fb_dout_flit,
    input logic      fb_snp_valid,
    input logic      fb_snp_ready,
    input logic      fb_rsp_valid,
    input logic      fb_rsp_ready,
    input fab_rsp_t  fb_rsp_flit,
    input logic      fb_din_valid,
    input logic      fb_din_ready,
    input fab_data_t fb_din_flit,

    input logic     lock_req_valid,
    input logic     lock_req_ready,
    input fab_req_t lock_req_flit,
    input logic     lock_rsp_valid,
    input logic     lock_rsp_ready,
    input fab_rsp_t lock_rsp_flit,

    input logic stop,
    input logic ack,
    input logic flush_done,

    input logic               settled,
    input logic               offer_open,
    input logic               wb_closed,
    input logic [NumTags-1:0] req_outstanding,
    input logic [NumTags-1:0] wb_outstanding
);

  logic req_fire;
  logic wb_fire;
  logic lock_fire;
  logic cl_req_fire;
  logic cl_rsp_fire;

  assign req_fire    = fb_req_valid && fb_req_ready;
  assign wb_fire     = fb_wb_valid && fb_wb_ready;
  assign lock_fire   = lock_req_valid && lock_req_ready;
  assign cl_req_fire = cl_req_valid && cl_req_ready;
  assign cl_rsp_fire = cl_rsp_valid && cl_rsp_ready;

  logic [NumTags-1:0] outstanding;
  assign outstanding = req_outstanding | wb_outstanding;

  // HANDSHAKES OFFERED BY THE SHIM
  a_fb_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_req_valid && !fb_req_ready |=> fb_req_valid && $stable(
      fb_req_flit
  ));

  a_fb_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_wb_valid && !fb_wb_ready |=> fb_wb_valid && $stable(
      fb_wb_flit
  ));

  a_fb_snprsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_snprsp_valid && !fb_snprsp_ready |=> fb_snprsp_valid && $stable(
      fb_snprsp_flit
  ));

  a_fb_dout_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_dout_valid && !fb_dout_ready |=> fb_dout_valid && $stable(
      fb_dout_flit
  ));

  a_lock_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_req_valid && !lock_req_ready |=> lock_req_valid && $stable(
      lock_req_flit
  ));

  a_cl_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_snp_valid && !cl_snp_ready |=> cl_snp_valid && $stable(
      cl_snp_flit
  ));

  a_cl_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_rsp_valid && !cl_rsp_ready |=> cl_rsp_valid && $stable(
      cl_rsp_flit
  ));

  a_cl_din_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_din_valid && !cl_din_ready |=> cl_din_valid && $stable(
      cl_din_flit
  ));

  // HANDSHAKES OFFERED TO THE SHIM
  // These check the testbench, because the shim's own offers depend on them.
  a_cl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_req_valid && !cl_req_ready |=> cl_req_valid && $stable(
      cl_req_flit
  ));

  a_cl_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_wb_valid && !cl_wb_ready |=> cl_wb_valid && $stable(
      cl_wb_flit
  ));

  a_fb_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_rsp_valid && !fb_rsp_ready |=> fb_rsp_valid && $stable(
      fb_rsp_flit
  ));

  a_lock_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_rsp_valid && !lock_rsp_ready |=> lock_rsp_valid && $stable(
      lock_rsp_flit
  ));

  a_wb_channel_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_wb_valid |-> cl_wb_flit.op inside {OpWriteBack, OpEvict});

  // One tag space across both request channels
  a_tag_free_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !outstanding[fb_req_flit.tag]);

  a_wb_tag_free_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fire |-> !outstanding[fb_wb_flit.tag] && !(req_fire && fb_req_flit.tag == fb_wb_flit.tag));

  // RESET
  // Nothing moves while the shim is in reset.
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!cl_req_ready && !cl_wb_ready && !cl_snprsp_ready && !cl_dout_ready &&
              !cl_snp_valid && !cl_rsp_valid && !cl_din_valid &&
              !fb_req_valid && !fb_wb_valid && !fb_snprsp_valid && !fb_dout_valid &&
              !fb_snp_ready && !fb_rsp_ready && !fb_din_ready &&
              !lock_req_valid && !lock_rsp_ready && !ack);
    end
  end

  // STEERING
  a_locked_to_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_req_valid |-> lock_req_flit.op == OpLocked);

  a_locked_never_to_fabric :
  assert property (@(posedge clk) disable iff (!rst_n) fb_req_valid |-> fb_req_flit.op != OpLocked);

  a_one_request_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !(fb_req_valid && lock_req_valid));

  // PASS-THROUGH
  // No request is staged, so every request transfer is a cluster transfer in
  // the same cycle with the same flit.
  a_req_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_req_valid |-> cl_req_valid && fb_req_flit == cl_req_flit);

  a_lock_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_req_valid |-> cl_req_valid && lock_req_flit == cl_req_flit);

  a_req_fire_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) cl_req_fire == (req_fire || lock_fire));

  a_wb_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_wb_valid |-> cl_wb_valid && fb_wb_flit == cl_wb_flit);

  a_wb_fire_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) (cl_wb_valid && cl_wb_ready) == wb_fire);

  // STOP
  // While stopped, an offer to the fabric or the intake is only the
  // continuation of an offer made in an earlier cycle.
  a_no_new_request_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop && (fb_req_valid || lock_req_valid) |->
      $past(
      rst_n && ((fb_req_valid && !fb_req_ready) || (lock_req_valid && !lock_req_ready))
  ));

  a_no_request_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop && cl_req_fire |-> $past(
      rst_n && ((fb_req_valid && !fb_req_ready) || (lock_req_valid && !lock_req_ready))
  ));

  a_offer_flag :
  assert property (@(posedge clk) disable iff (!rst_n) offer_open == $past(
      rst_n && ((fb_req_valid && !fb_req_ready) || (lock_req_valid && !lock_req_ready))
  ));

  a_ack_needs_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> $past(stop));

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) ack && stop |=> ack);

  a_ack_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !stop |=> !ack);

  // An offer held open to the fabric counts as outstanding, and one held open
  // to the intake does not.
  a_ack_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack && stop |-> settled && outstanding == '0 && !fb_req_valid && wb_closed);

  a_quiet_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack && stop |-> !req_fire && !wb_fire && !(cl_req_fire && !lock_fire));

  // WRITEBACK CLOSE
  a_wb_closed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_closed && stop |-> !fb_wb_valid && !cl_wb_ready);

  a_wb_close_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_closed && stop |-> settled && req_outstanding == '0 && !fb_req_valid);

  // The channel closes in the first stopped cycle after the drain that carries
  // no writeback offer of an earlier cycle, whatever the cluster offers anew.
  a_wb_close_not_held_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && stop
  ) && stop && settled && req_outstanding == '0 && !$past(
      rst_n && fb_req_valid && !fb_req_ready
  ) && !$past(
      rst_n && fb_wb_valid && !fb_wb_ready
  ) |-> wb_closed);

  a_wb_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_wb_valid && !fb_wb_ready && stop |=> !wb_closed);

  // Snoop traffic and completions are never gated
  a_snprsp_flows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_snprsp_valid == fb_snprsp_valid && cl_snprsp_ready == fb_snprsp_ready);

  a_dout_flows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_dout_valid == fb_dout_valid && cl_dout_ready == fb_dout_ready);

  a_snp_flows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_snp_valid == fb_snp_valid && cl_snp_ready == fb_snp_ready);

  a_din_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_din_valid |-> fb_din_valid && cl_din_flit == fb_din_flit);

  a_flush_done_high :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done);

  // RESPONSE MERGE
  // Neither source waits through two transfers of the other.
  logic fb_skipped_q;
  logic lock_skipped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_skipped_q   <= 1'b0;
      lock_skipped_q <= 1'b0;
    end else if (cl_rsp_fire) begin
      fb_skipped_q   <= fb_rsp_valid && !fb_rsp_ready;
      lock_skipped_q <= lock_rsp_valid && !lock_rsp_ready;
    end
  end

  a_rsp_fair_fabric :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_rsp_fire && fb_skipped_q |-> fb_rsp_ready);

  a_rsp_fair_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_rsp_fire && lock_skipped_q |-> lock_rsp_ready);

  a_rsp_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fb_rsp_ready && lock_rsp_ready && fb_rsp_valid && lock_rsp_valid));

  a_rsp_from_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_rsp_fire |-> (fb_rsp_ready && fb_rsp_valid && cl_rsp_flit == fb_rsp_flit) ||
      (lock_rsp_ready && lock_rsp_valid && cl_rsp_flit == lock_rsp_flit));

  // COVERAGE
  c_ack :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ack));
  c_offer_at_stop :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(stop) && offer_open && fb_req_valid);
  c_lock_offer_after_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ack && lock_fire);
  c_wb_offer_at_close :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(wb_closed) && cl_wb_valid);
  c_wb_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n) stop && !ack && wb_fire);
  c_rsp_contended :
  cover property (@(posedge clk) disable iff (!rst_n) fb_rsp_valid && lock_rsp_valid);
  c_stale_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
      fb_rsp_valid && fb_rsp_ready && !outstanding[fb_rsp_flit.tag]);

endmodule

bind pls_cshim pls_cshim_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cl_req_valid   (cl_req.valid),
    .cl_req_ready   (cl_req.ready),
    .cl_req_flit    (cl_req.flit),
    .cl_wb_valid    (cl_wb.valid),
    .cl_wb_ready    (cl_wb.ready),
    .cl_wb_flit     (cl_wb.flit),
    .cl_snprsp_valid(cl_snprsp.valid),
    .cl_snprsp_ready(cl_snprsp.ready),
    .cl_dout_valid  (cl_dout.valid),
    .cl_dout_ready  (cl_dout.ready),
    .cl_snp_valid   (cl_snp.valid),
    .cl_snp_ready   (cl_snp.ready),
    .cl_snp_flit    (cl_snp.flit),
    .cl_rsp_valid   (cl_rsp.valid),
    .cl_rsp_ready   (cl_rsp.ready),
    .cl_rsp_flit    (cl_rsp.flit),
    .cl_din_valid   (cl_din.valid),
    .cl_din_ready   (cl_din.ready),
    .cl_din_flit    (cl_din.flit),
    .fb_req_valid   (fb_req.valid),
    .fb_req_ready   (fb_req.ready),
    .fb_req_flit    (fb_req.flit),
    .fb_wb_valid    (fb_wb.valid),
    .fb_wb_ready    (fb_wb.ready),
    .fb_wb_flit     (fb_wb.flit),
    .fb_snprsp_valid(fb_snprsp.valid),
    .fb_snprsp_ready(fb_snprsp.ready),
    .fb_snprsp_flit (fb_snprsp.flit),
    .fb_dout_valid  (fb_dout.valid),
    .fb_dout_ready  (fb_dout.ready),
    .fb_dout_flit   (fb_dout.flit),
    .fb_snp_valid   (fb_snp.valid),
    .fb_snp_ready   (fb_snp.ready),
    .fb_rsp_valid   (fb_rsp.valid),
    .fb_rsp_ready   (fb_rsp.ready),
    .fb_rsp_flit    (fb_rsp.flit),
    .fb_din_valid   (fb_din.valid),
    .fb_din_ready   (fb_din.ready),
    .fb_din_flit    (fb_din.flit),
    .lock_req_valid (lock_req.valid),
    .lock_req_ready (lock_req.ready),
    .lock_req_flit  (lock_req.flit),
    .lock_rsp_valid (lock_rsp.valid),
    .lock_rsp_ready (lock_rsp.ready),
    .lock_rsp_flit  (lock_rsp.flit),
    .stop           (stop.stop),
    .ack            (stop.ack),
    .flush_done     (stop.flush_done),
    .settled        (settled),
    .offer_open     (offer_q),
    .wb_closed      (wb_closed_q),
    .req_outstanding(req_out_q),
    .wb_outstanding (wb_out_q)
);
