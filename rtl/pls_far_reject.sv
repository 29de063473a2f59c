// Far-atomic responder for builds without the far-atomics engine.
module pls_far_reject
  import pls_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    pls_chan_if.rx far_req,  // fab_req_t
    pls_chan_if.tx far_rsp   // fab_rsp_t
);

  logic     rsp_valid_q;
  fab_rsp_t rsp_q;

  // One response register, refilled in the cycle it drains, closed in reset
  assign far_req.ready = rst_n && (!rsp_valid_q || far_rsp.ready);
  assign far_rsp.valid = rsp_valid_q;
  assign far_rsp.flit  = rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (far_req.ready) begin
      rsp_valid_q <= far_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (far_req.valid && far_req.ready) begin
      rsp_q.dst    <= far_req.flit.src;
      rsp_q.src    <= node;
      rsp_q.tag    <= far_req.flit.tag;
      rsp_q.status <= RspUnsupported;
      rsp_q.result <= '0;
    end
  end

endmodule
