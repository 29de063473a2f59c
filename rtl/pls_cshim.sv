// Cluster port shim that diverts locked requests and drains the cluster on stop.
module pls_cshim
  import pls_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input node_t  node,        // this cluster's agent
    input timer_t settle_time, // ack withheld this long after reset

    // CLUSTER SIDE
    pls_chan_if.rx cl_req,     // fab_req_t, new requests, locked requests included
    pls_chan_if.rx cl_wb,      // fab_req_t, writebacks and clean evictions
    pls_chan_if.rx cl_snprsp,  // fab_rsp_t, snoop responses without data
    pls_chan_if.rx cl_dout,    // fab_data_t, snoop responses with data
    pls_chan_if.tx cl_snp,     // fab_snp_t
    pls_chan_if.tx cl_rsp,     // fab_rsp_t, completions (fabric and intake merged)
    pls_chan_if.tx cl_din,     // fab_data_t, read data

    // FABRIC SIDE
    pls_chan_if.tx fb_req,
    pls_chan_if.tx fb_wb,
    pls_chan_if.tx fb_snprsp,
    pls_chan_if.tx fb_dout,
    pls_chan_if.rx fb_snp,
    pls_chan_if.rx fb_rsp,
    pls_chan_if.rx fb_din,

    // INTAKE
    pls_chan_if.tx lock_req,  // fab_req_t, OpLocked requests
    pls_chan_if.rx lock_rsp,  // fab_rsp_t, their single response

    pls_stop_if.agent stop
);

  // RESET AND SETTLE
  logic   released_q;  // stop seen low since reset
  timer_t settle_q;
  logic   settled;
  logic   settled_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= 1'b0;
      settle_q   <= settle_time;
    end else begin
      if (!stop.stop) begin
        released_q <= 1'b1;
      end
      if (!settled) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign settled         = settle_q == '0;
  assign settled_next    = settled || settle_q == timer_t'(1);

  // ALWAYS-OPEN CHANNELS
  assign fb_snprsp.valid = rst_n && cl_snprsp.valid;
  assign fb_snprsp.flit  = cl_snprsp.flit;
  assign cl_snprsp.ready = rst_n && fb_snprsp.ready;

  assign fb_dout.valid   = rst_n && cl_dout.valid;
  assign fb_dout.flit    = cl_dout.flit;
  assign cl_dout.ready   = rst_n && fb_dout.ready;

  assign cl_snp.valid    = rst_n && fb_snp.valid;
  assign cl_snp.flit     = fb_snp.flit;
  assign fb_snp.ready    = rst_n && cl_snp.ready;

  assign cl_din.valid    = rst_n && fb_din.valid;
  assign cl_din.flit     = fb_din.flit;
  assign fb_din.ready    = rst_n && cl_din.ready;

  // NEW REQUESTS
  // No request is staged. The cluster holds its flit, and an offer made while
  // the port was open stays open after stop until the fabric or the intake
  // takes it, because a valid may not fall before its transfer.
  logic req_open;
  logic req_gate;
  logic req_locked;
  logic offer_q;  // an offer of an earlier cycle is still open
  logic fb_req_held;  // next cycle carries an open offer to the fabric

  assign req_open       = released_q && !stop.stop;
  assign req_gate       = rst_n && (req_open || offer_q);
  assign req_locked     = cl_req.flit.op == OpLocked;

  assign fb_req.valid   = req_gate && cl_req.valid && !req_locked;
  assign fb_req.flit    = cl_req.flit;
  assign lock_req.valid = req_gate && cl_req.valid && req_locked;
  assign lock_req.flit  = cl_req.flit;
  assign cl_req.ready   = req_gate && (req_locked ? lock_req.ready : fb_req.ready);

  assign fb_req_held    = fb_req.valid && !fb_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= fb_req_held || (lock_req.valid && !lock_req.ready);
    end
  end

  // WRITEBACKS
  logic wb_closed_q;  // closed after the drain, until stop falls
  logic wb_open;
  logic fb_wb_held;  // next cycle carries an open writeback offer

  assign wb_open     = rst_n && released_q && !(stop.stop && wb_closed_q);
  assign fb_wb.valid = wb_open && cl_wb.valid;
  assign fb_wb.flit  = cl_wb.flit;
  assign cl_wb.ready = wb_open && fb_wb.ready;
  assign fb_wb_held  = fb_wb.valid && !fb_wb.ready;

  // RESPONSE MERGE
  // Round robin between fabric completions and intake responses. A grant is
  // kept while the cluster stalls it, so the offered flit does not change.
  logic rsp_intake_turn_q;
  logic rsp_hold_q;
  logic rsp_hold_intake_q;
  logic rsp_pick_intake;
  logic rsp_fire;

  always_comb begin
    if (rsp_hold_q) begin
      rsp_pick_intake = rsp_hold_intake_q;
    end else begin
      rsp_pick_intake = lock_rsp.valid && (!fb_rsp.valid || rsp_intake_turn_q);
    end
  end

  assign cl_rsp.valid   = rst_n && (fb_rsp.valid || lock_rsp.valid);
  assign cl_rsp.flit    = rsp_pick_intake ? lock_rsp.flit : fb_rsp.flit;
  assign fb_rsp.ready   = rst_n && !rsp_pick_intake && cl_rsp.ready;
  assign lock_rsp.ready = rst_n && rsp_pick_intake && cl_rsp.ready;
  assign rsp_fire       = cl_rsp.valid && cl_rsp.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_intake_turn_q <= 1'b0;
      rsp_hold_q        <= 1'b0;
      rsp_hold_intake_q <= 1'b0;
    end else begin
      rsp_hold_q        <= cl_rsp.valid && !cl_rsp.ready;
      rsp_hold_intake_q <= rsp_pick_intake;
      if (rsp_fire) begin
        rsp_intake_turn_q <= !rsp_pick_intake;
      end
    end
  end

  // OUTSTANDING TAGS
  // Requests and writebacks are tracked apart, because only the requests hold
  // off the writeback close.
  logic [NumTags-1:0] req_out_q;
  logic [NumTags-1:0] wb_out_q;
  logic [NumTags-1:0] req_set;
  logic [NumTags-1:0] wb_set;
  logic [NumTags-1:0] tag_clear;
  logic [NumTags-1:0] req_out_next;
  logic [NumTags-1:0] wb_out_next;

  always_comb begin
    req_set   = '0;
    wb_set    = '0;
    tag_clear = '0;
    if (fb_req.valid && fb_req.ready) begin
      req_set[fb_req.flit.tag] = 1'b1;
    end
    if (fb_wb.valid && fb_wb.ready) begin
      wb_set[fb_wb.flit.tag] = 1'b1;
    end
    if (fb_rsp.valid && fb_rsp.ready) begin
      tag_clear[fb_rsp.flit.tag] = 1'b1;
    end
    if (fb_din.valid && fb_din.ready && fb_din.flit.kind == DataRead) begin
      tag_clear[fb_din.flit.tag] = 1'b1;
    end
  end

  // A tag issued in the cycle of a completion with the same tag belongs to a
  // newer request, so the set wins.
  assign req_out_next = (req_out_q & ~tag_clear) | req_set;
  assign wb_out_next  = (wb_out_q & ~tag_clear) | wb_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_out_q <= '0;
      wb_out_q  <= '0;
    end else begin
      req_out_q <= req_out_next;
      wb_out_q  <= wb_out_next;
    end
  end

  // DRAIN, CLOSE AND ACKNOWLEDGE
  // Evaluated on the state of the next cycle. The requests have drained once
  // the settle time is over, no forwarded request is open and no offer to the
  // fabric is held. The writeback channel then closes in the first cycle that
  // carries no writeback offer from an earlier cycle, so a cluster that evicts
  // every cycle cannot hold it open. The acknowledgement waits for the
  // forwarded writebacks as well.
  logic drained_next;
  logic close_next;
  logic ack_q;

  assign drained_next = settled_next && (req_out_next == '0) && !fb_req_held;
  assign close_next   = wb_closed_q || (drained_next && !fb_wb_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_closed_q <= 1'b0;
      ack_q       <= 1'b0;
    end else begin
      wb_closed_q <= stop.stop && close_next;
      ack_q       <= stop.stop && (ack_q || (close_next && wb_out_next == '0));
    end
  end

  // Held low through reset, before the first edge clears the flop
  assign stop.ack        = rst_n && ack_q;
  assign stop.flush_done = 1'b1;
  assign stop.debt       = 1'b0;

  // The shim forwards flits unchanged, so its own node and the flush request
  // are not needed.
  logic unused;
  assign unused = ^{node, stop.flush};

endmodule
