// Flat-port wrapper of the executor for equivalence runs on its mutants.
module pls_rmw_eqy
  import pls_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  socket_t                     socket_id,
    input  socket_t                     master_socket,
    input  timer_t                      access_timeout,
    input  logic                        start_valid,
    output logic                        start_ready,
    input  lock_op_t                    start_op,
    output logic                        done_valid,
    input  logic                        done_ready,
    output lock_done_t                  done,
    input  logic       [MaxSockets-1:0] rx_valid,
    input  lock_msg_t  [MaxSockets-1:0] rx_msg,
    output logic                        tx_valid,
    input  logic                        tx_ready,
    output msg_tx_t                     tx_flit,
    output logic                        idle,
    output logic                        access_idle,
    output logic                        abort_done,
    output logic                        abort_committed,
    output logic                        abort_debt,
    output epoch_t                      abort_epoch,
    output logic                        torn_valid,
    output paddr_t                      torn_addr0,
    output paddr_t                      torn_addr1,
    output logic                        expired_valid,
    output paddr_t                      expired_addr,
    output logic                        init_committed,
    output logic                        init_debt,
    input  logic                        watchdog_release,
    output logic                        req_valid,
    input  logic                        req_ready,
    output fab_req_t                    req,
    input  logic                        rsp_valid,
    output logic                        rsp_ready,
    input  fab_rsp_t                    rsp,
    input  logic                        din_valid,
    output logic                        din_ready,
    input  fab_data_t                   din,
    output logic       [           1:0] rmw_stray
);

  pls_exec_if exec ();
  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_holder_if holder ();
  pls_event_if events ();
  pls_chan_if #(.T(fab_req_t)) fb_req ();
  pls_chan_if #(.T(fab_rsp_t)) fb_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_din ();

  assign exec.start_valid = start_valid;
  assign exec.start_op = start_op;
  assign start_ready = exec.start_ready;
  assign done_valid = exec.done_valid;
  assign done = exec.done;
  assign exec.done_ready = done_ready;
  assign msg_rx.valid = rx_valid;
  assign msg_rx.msg = rx_msg;
  assign tx_valid = msg_tx.valid;
  assign tx_flit = msg_tx.flit;
  assign msg_tx.ready = tx_ready;
  assign idle = holder.idle;
  assign access_idle = holder.access_idle;
  assign abort_done = holder.abort_done;
  assign abort_committed = holder.abort_committed;
  assign abort_debt = holder.abort_debt;
  assign abort_epoch = holder.abort_epoch;
  assign torn_valid = holder.torn_valid;
  assign torn_addr0 = holder.torn_addr0;
  assign torn_addr1 = holder.torn_addr1;
  assign expired_valid = holder.expired_valid;
  assign expired_addr = holder.expired_addr;
  assign init_committed = holder.init_committed;
  assign init_debt = holder.init_debt;
  assign holder.watchdog_release = watchdog_release;
  assign req_valid = fb_req.valid;
  assign req = fb_req.flit;
  assign fb_req.ready = req_ready;
  assign fb_rsp.valid = rsp_valid;
  assign fb_rsp.flit = rsp;
  assign rsp_ready = fb_rsp.ready;
  assign fb_din.valid = din_valid;
  assign fb_din.flit = din;
  assign din_ready = fb_din.ready;
  assign rmw_stray = events.rmw_stray;

  pls_rmw u_rmw (
      .clk           (clk),
      .rst_n         (rst_n),
      .socket_id     (socket_id),
      .master_socket (master_socket),
      .access_timeout(access_timeout),
      .exec          (exec),
      .msg_rx        (msg_rx),
      .msg_tx        (msg_tx),
      .holder        (holder),
      .events        (events),
      .fb_req        (fb_req),
      .fb_rsp        (fb_rsp),
      .fb_din        (fb_din)
  );

endmodule
