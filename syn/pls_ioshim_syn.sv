// Synthesis shell of one root-port shim with its channels flattened.
module pls_ioshim_syn
  import pls_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input node_t  node,
    input timer_t settle_time,

    input  logic      rp_in_p_valid,
    output logic      rp_in_p_ready,
    input  pcie_tlp_t rp_in_p_flit,

    input  logic      rp_in_np_valid,
    output logic      rp_in_np_ready,
    input  pcie_tlp_t rp_in_np_flit,

    input  logic      rp_in_cpl_valid,
    output logic      rp_in_cpl_ready,
    input  pcie_tlp_t rp_in_cpl_flit,

    output logic      rp_out_p_valid,
    input  logic      rp_out_p_ready,
    output pcie_tlp_t rp_out_p_flit,

    output logic      rp_out_np_valid,
    input  logic      rp_out_np_ready,
    output pcie_tlp_t rp_out_np_flit,

    output logic      rp_out_cpl_valid,
    input  logic      rp_out_cpl_ready,
    output pcie_tlp_t rp_out_cpl_flit,

    output logic     fb_req_valid,
    input  logic     fb_req_ready,
    output fab_req_t fb_req_flit,

    input  logic     fb_rsp_valid,
    output logic     fb_rsp_ready,
    input  fab_rsp_t fb_rsp_flit,

    input  logic      fb_din_valid,
    output logic      fb_din_ready,
    input  fab_data_t fb_din_flit,

    input  logic     fb_tgt_valid,
    output logic     fb_tgt_ready,
    input  fab_req_t fb_tgt_flit,

    output logic     fb_tgt_rsp_valid,
    input  logic     fb_tgt_rsp_ready,
    output fab_rsp_t fb_tgt_rsp_flit,

    output logic      fb_tgt_data_valid,
    input  logic      fb_tgt_data_ready,
    output fab_data_t fb_tgt_data_flit,

    pls_stop_if.agent stop
);

  pls_chan_if #(.T(pcie_tlp_t)) rp_in_p ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_in_np ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_in_cpl ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_p ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_np ();
  pls_chan_if #(.T(pcie_tlp_t)) rp_out_cpl ();
  pls_chan_if #(.T(fab_req_t)) fb_req ();
  pls_chan_if #(.T(fab_rsp_t)) fb_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_din ();
  pls_chan_if #(.T(fab_req_t)) fb_tgt ();
  pls_chan_if #(.T(fab_rsp_t)) fb_tgt_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_tgt_data ();

  assign rp_in_p.valid     = rp_in_p_valid;
  assign rp_in_p.flit      = rp_in_p_flit;
  assign rp_in_p_ready     = rp_in_p.ready;

  assign rp_in_np.valid    = rp_in_np_valid;
  assign rp_in_np.flit     = rp_in_np_flit;
  assign rp_in_np_ready    = rp_in_np.ready;

  assign rp_in_cpl.valid   = rp_in_cpl_valid;
  assign rp_in_cpl.flit    = rp_in_cpl_flit;
  assign rp_in_cpl_ready   = rp_in_cpl.ready;

  assign rp_out_p_valid    = rp_out_p.valid;
  assign rp_out_p_flit     = rp_out_p.flit;
  assign rp_out_p.ready    = rp_out_p_ready;

  assign rp_out_np_valid   = rp_out_np.valid;
  assign rp_out_np_flit    = rp_out_np.flit;
  assign rp_out_np.ready   = rp_out_np_ready;

  assign rp_out_cpl_valid  = rp_out_cpl.valid;
  assign rp_out_cpl_flit   = rp_out_cpl.flit;
  assign rp_out_cpl.ready  = rp_out_cpl_ready;

  assign fb_req_valid      = fb_req.valid;
  assign fb_req_flit       = fb_req.flit;
  assign fb_req.ready      = fb_req_ready;

  assign fb_rsp.valid      = fb_rsp_valid;
  assign fb_rsp.flit       = fb_rsp_flit;
  assign fb_rsp_ready      = fb_rsp.ready;

  assign fb_din.valid      = fb_din_valid;
  assign fb_din.flit       = fb_din_flit;
  assign fb_din_ready      = fb_din.ready;

  assign fb_tgt.valid      = fb_tgt_valid;
  assign fb_tgt.flit       = fb_tgt_flit;
  assign fb_tgt_ready      = fb_tgt.ready;

  assign fb_tgt_rsp_valid  = fb_tgt_rsp.valid;
  assign fb_tgt_rsp_flit   = fb_tgt_rsp.flit;
  assign fb_tgt_rsp.ready  = fb_tgt_rsp_ready;

  assign fb_tgt_data_valid = fb_tgt_data.valid;
  assign fb_tgt_data_flit  = fb_tgt_data.flit;
  assign fb_tgt_data.ready = fb_tgt_data_ready;

  pls_ioshim u_ioshim (
      .clk        (clk),
      .rst_n      (rst_n),
      .node       (node),
      .settle_time(settle_time),
      .rp_in_p    (rp_in_p),
      .rp_in_np   (rp_in_np),
      .rp_in_cpl  (rp_in_cpl),
      .rp_out_p   (rp_out_p),
      .rp_out_np  (rp_out_np),
      .rp_out_cpl (rp_out_cpl),
      .fb_req     (fb_req),
      .fb_rsp     (fb_rsp),
      .fb_din     (fb_din),
      .fb_tgt     (fb_tgt),
      .fb_tgt_rsp (fb_tgt_rsp),
      .fb_tgt_data(fb_tgt_data),
      .stop       (stop)
  );

endmodule
