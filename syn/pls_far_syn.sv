// Flat-port shell of the far-atomics engine for synthesis alone.
module pls_far_syn
  import pls_pkg::*;
  import pls_far_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node,

    input  logic     far_req_valid,
    output logic     far_req_ready,
    input  fab_req_t far_req_flit,

    output logic     far_rsp_valid,
    input  logic     far_rsp_ready,
    output fab_rsp_t far_rsp_flit,

    output logic    far_rd_valid,
    input  logic    far_rd_ready,
    output far_rd_t far_rd_flit,

    input  logic       far_rdata_valid,
    output logic       far_rdata_ready,
    input  far_rdata_t far_rdata_flit,

    output logic    far_wb_valid,
    input  logic    far_wb_ready,
    output far_wb_t far_wb_flit,

    input logic       line_wanted_valid,
    input line_addr_t line_wanted
);

  pls_chan_if #(.T(fab_req_t)) far_req ();
  pls_chan_if #(.T(fab_rsp_t)) far_rsp ();
  pls_chan_if #(.T(far_rd_t)) far_rd ();
  pls_chan_if #(.T(far_rdata_t)) far_rdata ();
  pls_chan_if #(.T(far_wb_t)) far_wb ();

  assign far_req.valid   = far_req_valid;
  assign far_req.flit    = far_req_flit;
  assign far_req_ready   = far_req.ready;

  assign far_rsp_valid   = far_rsp.valid;
  assign far_rsp_flit    = far_rsp.flit;
  assign far_rsp.ready   = far_rsp_ready;

  assign far_rd_valid    = far_rd.valid;
  assign far_rd_flit     = far_rd.flit;
  assign far_rd.ready    = far_rd_ready;

  assign far_rdata.valid = far_rdata_valid;
  assign far_rdata.flit  = far_rdata_flit;
  assign far_rdata_ready = far_rdata.ready;

  assign far_wb_valid    = far_wb.valid;
  assign far_wb_flit     = far_wb.flit;
  assign far_wb.ready    = far_wb_ready;

  pls_far u_far (
      .clk              (clk),
      .rst_n            (rst_n),
      .node             (node),
      .far_req          (far_req),
      .far_rsp          (far_rsp),
      .far_rd           (far_rd),
      .far_rdata        (far_rdata),
      .far_wb           (far_wb),
      .line_wanted_valid(line_wanted_valid),
      .line_wanted      (line_wanted)
  );

endmodule
