// Synthesis shell of one cluster shim with its channels flattened.
module pls_cshim_syn
  import pls_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input node_t  node,
    input timer_t settle_time,

    input  logic     cl_req_valid,
    output logic     cl_req_ready,
    input  fab_req_t cl_req_flit,

    input  logic     cl_wb_valid,
    output logic     cl_wb_ready,
    input  fab_req_t cl_wb_flit,

    input  logic     cl_snprsp_valid,
    output logic     cl_snprsp_ready,
    input  fab_rsp_t cl_snprsp_flit,

    input  logic      cl_dout_valid,
    output logic      cl_dout_ready,
    input  fab_data_t cl_dout_flit,

    output logic     cl_snp_valid,
    input  logic     cl_snp_ready,
    output fab_snp_t cl_snp_flit,

    output logic     cl_rsp_valid,
    input  logic     cl_rsp_ready,
    output fab_rsp_t cl_rsp_flit,

    output logic      cl_din_valid,
    input  logic      cl_din_ready,
    output fab_data_t cl_din_flit,

    output logic     fb_req_valid,
    input  logic     fb_req_ready,
    output fab_req_t fb_req_flit,

    output logic     fb_wb_valid,
    input  logic     fb_wb_ready,
    output fab_req_t fb_wb_flit,

    output logic     fb_snprsp_valid,
    input  logic     fb_snprsp_ready,
    output fab_rsp_t fb_snprsp_flit,

    output logic      fb_dout_valid,
    input  logic      fb_dout_ready,
    output fab_data_t fb_dout_flit,

    input  logic     fb_snp_valid,
    output logic     fb_snp_ready,
    input  fab_snp_t fb_snp_flit,

    input  logic     fb_rsp_valid,
    output logic     fb_rsp_ready,
    input  fab_rsp_t fb_rsp_flit,

    input  logic      fb_din_valid,
    output logic      fb_din_ready,
    input  fab_data_t fb_din_flit,

    output logic     lock_req_valid,
    input  logic     lock_req_ready,
    output fab_req_t lock_req_flit,

    input  logic     lock_rsp_valid,
    output logic     lock_rsp_ready,
    input  fab_rsp_t lock_rsp_flit,

    pls_stop_if.agent stop
);

  pls_chan_if #(.T(fab_req_t)) cl_req ();
  pls_chan_if #(.T(fab_req_t)) cl_wb ();
  pls_chan_if #(.T(fab_rsp_t)) cl_snprsp ();
  pls_chan_if #(.T(fab_data_t)) cl_dout ();
  pls_chan_if #(.T(fab_snp_t)) cl_snp ();
  pls_chan_if #(.T(fab_rsp_t)) cl_rsp ();
  pls_chan_if #(.T(fab_data_t)) cl_din ();
  pls_chan_if #(.T(fab_req_t)) fb_req ();
  pls_chan_if #(.T(fab_req_t)) fb_wb ();
  pls_chan_if #(.T(fab_rsp_t)) fb_snprsp ();
  pls_chan_if #(.T(fab_data_t)) fb_dout ();
  pls_chan_if #(.T(fab_snp_t)) fb_snp ();
  pls_chan_if #(.T(fab_rsp_t)) fb_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_din ();
  pls_chan_if #(.T(fab_req_t)) lock_req ();
  pls_chan_if #(.T(fab_rsp_t)) lock_rsp ();

  assign cl_req.valid    = cl_req_valid;
  assign cl_req.flit     = cl_req_flit;
  assign cl_req_ready    = cl_req.ready;

  assign cl_wb.valid     = cl_wb_valid;
  assign cl_wb.flit      = cl_wb_flit;
  assign cl_wb_ready     = cl_wb.ready;

  assign cl_snprsp.valid = cl_snprsp_valid;
  assign cl_snprsp.flit  = cl_snprsp_flit;
  assign cl_snprsp_ready = cl_snprsp.ready;

  assign cl_dout.valid   = cl_dout_valid;
  assign cl_dout.flit    = cl_dout_flit;
  assign cl_dout_ready   = cl_dout.ready;

  assign cl_snp_valid    = cl_snp.valid;
  assign cl_snp_flit     = cl_snp.flit;
  assign cl_snp.ready    = cl_snp_ready;

  assign cl_rsp_valid    = cl_rsp.valid;
  assign cl_rsp_flit     = cl_rsp.flit;
  assign cl_rsp.ready    = cl_rsp_ready;

  assign cl_din_valid    = cl_din.valid;
  assign cl_din_flit     = cl_din.flit;
  assign cl_din.ready    = cl_din_ready;

  assign fb_req_valid    = fb_req.valid;
  assign fb_req_flit     = fb_req.flit;
  assign fb_req.ready    = fb_req_ready;

  assign fb_wb_valid     = fb_wb.valid;
  assign fb_wb_flit      = fb_wb.flit;
  assign fb_wb.ready     = fb_wb_ready;

  assign fb_snprsp_valid = fb_snprsp.valid;
  assign fb_snprsp_flit  = fb_snprsp.flit;
  assign fb_snprsp.ready = fb_snprsp_ready;

  assign fb_dout_valid   = fb_dout.valid;
  assign fb_dout_flit    = fb_dout.flit;
  assign fb_dout.ready   = fb_dout_ready;

  assign fb_snp.valid    = fb_snp_valid;
  assign fb_snp.flit     = fb_snp_flit;
  assign fb_snp_ready    = fb_snp.ready;

  assign fb_rsp.valid    = fb_rsp_valid;
  assign fb_rsp.flit     = fb_rsp_flit;
  assign fb_rsp_ready    = fb_rsp.ready;

  assign fb_din.valid    = fb_din_valid;
  assign fb_din.flit     = fb_din_flit;
  assign fb_din_ready    = fb_din.ready;

  assign lock_req_valid  = lock_req.valid;
  assign lock_req_flit   = lock_req.flit;
  assign lock_req.ready  = lock_req_ready;

  assign lock_rsp.valid  = lock_rsp_valid;
  assign lock_rsp.flit   = lock_rsp_flit;
  assign lock_rsp_ready  = lock_rsp.ready;

  pls_cshim u_cshim (
      .clk        (clk),
      .rst_n      (rst_n),
      .node       (node),
      .settle_time(settle_time),
      .cl_req     (cl_req),
      .cl_wb      (cl_wb),
      .cl_snprsp  (cl_snprsp),
      .cl_dout    (cl_dout),
      .cl_snp     (cl_snp),
      .cl_rsp     (cl_rsp),
      .cl_din     (cl_din),
      .fb_req     (fb_req),
      .fb_wb      (fb_wb),
      .fb_snprsp  (fb_snprsp),
      .fb_dout    (fb_dout),
      .fb_snp     (fb_snp),
      .fb_rsp     (fb_rsp),
      .fb_din     (fb_din),
      .lock_req   (lock_req),
      .lock_rsp   (lock_rsp),
      .stop       (stop)
  );

endmodule
