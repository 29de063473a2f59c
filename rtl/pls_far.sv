// Far-atomics engine of one home slice.
module pls_far
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    pls_chan_if.rx far_req,    // fab_req_t
    pls_chan_if.tx far_rsp,    // fab_rsp_t
    pls_chan_if.tx far_rd,     // far_rd_t
    pls_chan_if.rx far_rdata,  // far_rdata_t
    pls_chan_if.tx far_wb,     // far_wb_t

    input logic       line_wanted_valid,
    input line_addr_t line_wanted
);

  localparam int unsigned QueueDepth = 2;

  pls_far_if chain ();
  pls_chan_if #(.T(far_rd_t)) rd_push ();
  pls_chan_if #(.T(far_reject_t)) reject_push ();
  pls_chan_if #(.T(far_reject_t)) reject ();
  pls_chan_if #(.T(fab_rsp_t)) result_push ();
  pls_chan_if #(.T(fab_rsp_t)) result ();
  pls_chan_if #(.T(far_wb_t)) wb_push ();

  // TRACKER
  pls_far_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .far_req          (far_req),
      .rd_push          (rd_push),
      .reject_push      (reject_push),
      .line_wanted_valid(line_wanted_valid),
      .line_wanted      (line_wanted),
      .chain            (chain)
  );

  // EXECUTE
  pls_far_exec u_exec (
      .clk        (clk),
      .rst_n      (rst_n),
      .node       (node),
      .far_rdata  (far_rdata),
      .result_push(result_push),
      .wb_push    (wb_push),
      .chain      (chain)
  );

  // RESPONSES
  pls_far_rsp u_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .node   (node),
      .result (result),
      .reject (reject),
      .far_rsp(far_rsp)
  );

  // QUEUES
  pls_fifo #(
      .T    (far_rd_t),
      .DEPTH(QueueDepth)
  ) u_rd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_push.valid),
      .in_ready (rd_push.ready),
      .in_data  (rd_push.flit),
      .out_valid(far_rd.valid),
      .out_ready(far_rd.ready),
      .out_data (far_rd.flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pls_fifo #(
      .T    (far_reject_t),
      .DEPTH(QueueDepth)
  ) u_reject_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reject_push.valid),
      .in_ready (reject_push.ready),
      .in_data  (reject_push.flit),
      .out_valid(reject.valid),
      .out_ready(reject.ready),
      .out_data (reject.flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pls_fifo #(
      .T    (fab_rsp_t),
      .DEPTH(QueueDepth)
  ) u_result_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_push.valid),
      .in_ready (result_push.ready),
      .in_data  (result_push.flit),
      .out_valid(result.valid),
      .out_ready(result.ready),
      .out_data (result.flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pls_fifo #(
      .T    (far_wb_t),
      .DEPTH(QueueDepth)
  ) u_wb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_push.valid),
      .in_ready (wb_push.ready),
      .in_data  (wb_push.flit),
      .out_valid(far_wb.valid),
      .out_ready(far_wb.ready),
      .out_data (far_wb.flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
