module tb_abort_order (
    tb_socket_if sif
);
  import pls_pkg::*;

  int unsigned open_by_tag[tag_t];  // requests in flight per tag
  int unsigned outstanding = 0;
  int unsigned stray_completions = 0;
  int unsigned aborts_seen = 0;
  int unsigned aborts_while_busy = 0;
  int unsigned acks_checked = 0;
  int unsigned acks_early = 0;
  bit abort_counted = 1'b0;
  epoch_t last_abort_epoch;

  function automatic void complete(tag_t tag);
    if (open_by_tag.exists(tag) && open_by_tag[tag] != 0) begin
      open_by_tag[tag]--;
      outstanding--;
    end else begin
      stray_completions++;
    end
  endfunction

  function automatic void report(string message);
    if (tb_top.env != null) tb_top.env.error(message);
    else $error("%s", message);
  endfunction

  // EXECUTOR ACCESSES
  // An AbortAck sent in the cycle of the last completion is accepted, while a
  // request accepted in the same cycle as the AbortAck counts as outstanding.
  always @(posedge sif.clk) begin
    automatic socket_t master = sif.up_socket;
    automatic socket_t port = sif.up_port;
    automatic link_flit_t tx = sif.link_tx_flit[port];
    automatic link_flit_t rx = sif.link_rx_flit[port];

    if (!sif.rst_n) begin
      open_by_tag.delete();
      outstanding   = 0;
      abort_counted = 1'b0;
    end else begin
      if (sif.rmw_req_valid[0] && sif.rmw_req_ready[0]) begin
        open_by_tag[sif.rmw_req_flit[0].tag]++;
        outstanding++;
      end
      if (sif.rmw_rsp_valid[0] && sif.rmw_rsp_ready[0]) complete(sif.rmw_rsp_flit[0].tag);
      if (sif.rmw_din_valid[0] && sif.rmw_din_ready[0]) complete(sif.rmw_din_flit[0].tag);

      // ABORT ARRIVAL
      // Counted once per epoch because a replayed copy or a duplicate can follow.
      if (sif.socket_id != master && sif.link_rx_valid[port] && rx.msg_valid
          && rx.msg.mtype == MsgAbort && !(abort_counted && rx.msg.epoch == last_abort_epoch))
      begin
        abort_counted = 1'b1;
        last_abort_epoch = rx.msg.epoch;
        aborts_seen++;
        if (outstanding != 0) aborts_while_busy++;
      end

      // ABORTACK ORDER
      // Only first transmissions are checked. A replay repeats the answer given
      // at the first send and can leave after Resume, when the next lock may
      // already have accesses in flight.
      if (sif.socket_id != master && sif.link_tx_valid[port] && tx.msg_valid
          && tx.msg.mtype == MsgAbortAck && !tx.replayed) begin
        acks_checked++;
        if (outstanding != 0) begin
          acks_early++;
          report($sformatf(
                 "socket %0d sent AbortAck(%0d) with %0d executor accesses outstanding",
                 sif.socket_id,
                 tx.msg.epoch,
                 outstanding
                 ));
        end
      end
    end
  end

  final
    $display(
        "abort order, socket %0d: %0d aborts (%0d with accesses outstanding), %0d AbortAcks checked, %0d early, %0d stray completions",
        sif.socket_id,
        aborts_seen,
        aborts_while_busy,
        acks_checked,
        acks_early,
        stray_completions
    );

endmodule
