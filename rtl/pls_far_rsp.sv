// Response port of one far-atomics engine, merging results and rejects.
module pls_far_rsp
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    pls_chan_if.rx result,  // fab_rsp_t
    pls_chan_if.rx reject,  // far_reject_t
    pls_chan_if.tx far_rsp  // fab_rsp_t
);

  logic     rsp_valid_q;
  fab_rsp_t rsp_q;
  logic     load;
  logic     take_reject;
  logic     reject_turn_q;  // rejects win the next tie

  // OUTPUT REGISTER
  // Refilled in the cycle it drains. Ties alternate so that neither source
  // waits behind a steady stream of the other.
  assign load = !rsp_valid_q || far_rsp.ready;
  assign take_reject = reject.valid && (!result.valid || reject_turn_q);
  assign result.ready = load && !take_reject;
  assign reject.ready = load && take_reject;

  assign far_rsp.valid = rst_n && rsp_valid_q;
  assign far_rsp.flit = rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q   <= 1'b0;
      reject_turn_q <= 1'b0;
    end else begin
      if (load) begin
        rsp_valid_q <= result.valid || reject.valid;
      end
      if (load && result.valid && reject.valid) begin
        reject_turn_q <= !reject_turn_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && take_reject) begin
      rsp_q.dst    <= reject.flit.dst;
      rsp_q.src    <= node;
      rsp_q.tag    <= reject.flit.tag;
      rsp_q.status <= reject.flit.status;
      rsp_q.result <= '0;
    end else if (load && result.valid) begin
      rsp_q <= result.flit;
    end
  end

endmodule
