// Signals of one socket's copy, with the transfers of the last clock edge captured.
interface tb_socket_if (
    input logic clk
);
  import pls_pkg::*;

  logic rst_n;
  socket_t socket_id;
  socket_t master_socket;
  socket_t up_socket;  // the socket's own master, its group master in a grouped build
  socket_t up_port;  // link port toward up_socket
  group_map_t socket_group;
  group_masters_t group_master;
  link_peers_t link_peer;

  logic [NumClusters-1:0] cl_req_valid;
  logic [NumClusters-1:0] cl_req_ready;
  fab_req_t [NumClusters-1:0] cl_req_flit;
  logic [NumClusters-1:0] cl_req_fire_q;

  logic [NumClusters-1:0] cl_wb_valid;
  logic [NumClusters-1:0] cl_wb_ready;
  fab_req_t [NumClusters-1:0] cl_wb_flit;
  logic [NumClusters-1:0] cl_wb_fire_q;

  logic [NumClusters-1:0] cl_snprsp_valid;
  logic [NumClusters-1:0] cl_snprsp_ready;
  fab_rsp_t [NumClusters-1:0] cl_snprsp_flit;
  logic [NumClusters-1:0] cl_snprsp_fire_q;

  logic [NumClusters-1:0] cl_dout_valid;
  logic [NumClusters-1:0] cl_dout_ready;
  fab_data_t [NumClusters-1:0] cl_dout_flit;
  logic [NumClusters-1:0] cl_dout_fire_q;

  logic [NumClusters-1:0] cl_snp_valid;
  logic [NumClusters-1:0] cl_snp_ready;
  fab_snp_t [NumClusters-1:0] cl_snp_flit;
  logic [NumClusters-1:0] cl_snp_fire_q;
  fab_snp_t [NumClusters-1:0] cl_snp_flit_q;

  logic [NumClusters-1:0] cl_rsp_valid;
  logic [NumClusters-1:0] cl_rsp_ready;
  fab_rsp_t [NumClusters-1:0] cl_rsp_flit;
  logic [NumClusters-1:0] cl_rsp_fire_q;
  fab_rsp_t [NumClusters-1:0] cl_rsp_flit_q;

  logic [NumClusters-1:0] cl_din_valid;
  logic [NumClusters-1:0] cl_din_ready;
  fab_data_t [NumClusters-1:0] cl_din_flit;
  logic [NumClusters-1:0] cl_din_fire_q;
  fab_data_t [NumClusters-1:0] cl_din_flit_q;

  logic [NumClusters-1:0] fc_req_valid;
  logic [NumClusters-1:0] fc_req_ready;
  fab_req_t [NumClusters-1:0] fc_req_flit;
  logic [NumClusters-1:0] fc_req_fire_q;
  fab_req_t [NumClusters-1:0] fc_req_flit_q;

  logic [NumClusters-1:0] fc_wb_valid;
  logic [NumClusters-1:0] fc_wb_ready;
  fab_req_t [NumClusters-1:0] fc_wb_flit;
  logic [NumClusters-1:0] fc_wb_fire_q;
  fab_req_t [NumClusters-1:0] fc_wb_flit_q;

  logic [NumClusters-1:0] fc_snprsp_valid;
  logic [NumClusters-1:0] fc_snprsp_ready;
  fab_rsp_t [NumClusters-1:0] fc_snprsp_flit;
  logic [NumClusters-1:0] fc_snprsp_fire_q;
  fab_rsp_t [NumClusters-1:0] fc_snprsp_flit_q;

  logic [NumClusters-1:0] fc_dout_valid;
  logic [NumClusters-1:0] fc_dout_ready;
  fab_data_t [NumClusters-1:0] fc_dout_flit;
  logic [NumClusters-1:0] fc_dout_fire_q;
  fab_data_t [NumClusters-1:0] fc_dout_flit_q;

  logic [NumClusters-1:0] fc_snp_valid;
  logic [NumClusters-1:0] fc_snp_ready;
  fab_snp_t [NumClusters-1:0] fc_snp_flit;
  logic [NumClusters-1:0] fc_snp_fire_q;

  logic [NumClusters-1:0] fc_rsp_valid;
  logic [NumClusters-1:0] fc_rsp_ready;
  fab_rsp_t [NumClusters-1:0] fc_rsp_flit;
  logic [NumClusters-1:0] fc_rsp_fire_q;

  logic [NumClusters-1:0] fc_din_valid;
  logic [NumClusters-1:0] fc_din_ready;
  fab_data_t [NumClusters-1:0] fc_din_flit;
  logic [NumClusters-1:0] fc_din_fire_q;

  logic [NumRootPorts-1:0] rp_in_p_valid;
  logic [NumRootPorts-1:0] rp_in_p_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_in_p_flit;
  logic [NumRootPorts-1:0] rp_in_p_fire_q;

  logic [NumRootPorts-1:0] rp_in_np_valid;
  logic [NumRootPorts-1:0] rp_in_np_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_in_np_flit;
  logic [NumRootPorts-1:0] rp_in_np_fire_q;

  logic [NumRootPorts-1:0] rp_in_cpl_valid;
  logic [NumRootPorts-1:0] rp_in_cpl_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_in_cpl_flit;
  logic [NumRootPorts-1:0] rp_in_cpl_fire_q;

  logic [NumRootPorts-1:0] rp_out_p_valid;
  logic [NumRootPorts-1:0] rp_out_p_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_p_flit;
  logic [NumRootPorts-1:0] rp_out_p_fire_q;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_p_flit_q;

  logic [NumRootPorts-1:0] rp_out_np_valid;
  logic [NumRootPorts-1:0] rp_out_np_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_np_flit;
  logic [NumRootPorts-1:0] rp_out_np_fire_q;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_np_flit_q;

  logic [NumRootPorts-1:0] rp_out_cpl_valid;
  logic [NumRootPorts-1:0] rp_out_cpl_ready;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_cpl_flit;
  logic [NumRootPorts-1:0] rp_out_cpl_fire_q;
  pcie_tlp_t [NumRootPorts-1:0] rp_out_cpl_flit_q;

  logic [NumRootPorts-1:0] fr_req_valid;
  logic [NumRootPorts-1:0] fr_req_ready;
  fab_req_t [NumRootPorts-1:0] fr_req_flit;
  logic [NumRootPorts-1:0] fr_req_fire_q;
  fab_req_t [NumRootPorts-1:0] fr_req_flit_q;

  logic [NumRootPorts-1:0] fr_rsp_valid;
  logic [NumRootPorts-1:0] fr_rsp_ready;
  fab_rsp_t [NumRootPorts-1:0] fr_rsp_flit;
  logic [NumRootPorts-1:0] fr_rsp_fire_q;

  logic [NumRootPorts-1:0] fr_din_valid;
  logic [NumRootPorts-1:0] fr_din_ready;
  fab_data_t [NumRootPorts-1:0] fr_din_flit;
  logic [NumRootPorts-1:0] fr_din_fire_q;

  logic [NumRootPorts-1:0] fr_tgt_valid;
  logic [NumRootPorts-1:0] fr_tgt_ready;
  fab_req_t [NumRootPorts-1:0] fr_tgt_flit;
  logic [NumRootPorts-1:0] fr_tgt_fire_q;

  logic [NumRootPorts-1:0] fr_tgt_rsp_valid;
  logic [NumRootPorts-1:0] fr_tgt_rsp_ready;
  fab_rsp_t [NumRootPorts-1:0] fr_tgt_rsp_flit;
  logic [NumRootPorts-1:0] fr_tgt_rsp_fire_q;
  fab_rsp_t [NumRootPorts-1:0] fr_tgt_rsp_flit_q;

  logic [NumRootPorts-1:0] fr_tgt_data_valid;
  logic [NumRootPorts-1:0] fr_tgt_data_ready;
  fab_data_t [NumRootPorts-1:0] fr_tgt_data_flit;
  logic [NumRootPorts-1:0] fr_tgt_data_fire_q;
  fab_data_t [NumRootPorts-1:0] fr_tgt_data_flit_q;

  logic [NumHomeSlices-1:0] hs_far_req_valid;
  logic [NumHomeSlices-1:0] hs_far_req_ready;
  fab_req_t [NumHomeSlices-1:0] hs_far_req_flit;
  logic [NumHomeSlices-1:0] hs_far_req_fire_q;

  logic [NumHomeSlices-1:0] hs_far_rsp_valid;
  logic [NumHomeSlices-1:0] hs_far_rsp_ready;
  fab_rsp_t [NumHomeSlices-1:0] hs_far_rsp_flit;
  logic [NumHomeSlices-1:0] hs_far_rsp_fire_q;
  fab_rsp_t [NumHomeSlices-1:0] hs_far_rsp_flit_q;

  logic [NumHomeSlices-1:0] hs_far_rd_valid;
  logic [NumHomeSlices-1:0] hs_far_rd_ready;
  far_rd_t [NumHomeSlices-1:0] hs_far_rd_flit;
  logic [NumHomeSlices-1:0] hs_far_rd_fire_q;
  far_rd_t [NumHomeSlices-1:0] hs_far_rd_flit_q;

  logic [NumHomeSlices-1:0] hs_far_rdata_valid;
  logic [NumHomeSlices-1:0] hs_far_rdata_ready;
  far_rdata_t [NumHomeSlices-1:0] hs_far_rdata_flit;
  logic [NumHomeSlices-1:0] hs_far_rdata_fire_q;

  logic [NumHomeSlices-1:0] hs_far_wb_valid;
  logic [NumHomeSlices-1:0] hs_far_wb_ready;
  far_wb_t [NumHomeSlices-1:0] hs_far_wb_flit;
  logic [NumHomeSlices-1:0] hs_far_wb_fire_q;
  far_wb_t [NumHomeSlices-1:0] hs_far_wb_flit_q;

  logic [1-1:0] rmw_req_valid;
  logic [1-1:0] rmw_req_ready;
  fab_req_t [1-1:0] rmw_req_flit;
  logic [1-1:0] rmw_req_fire_q;
  fab_req_t [1-1:0] rmw_req_flit_q;

  logic [1-1:0] rmw_rsp_valid;
  logic [1-1:0] rmw_rsp_ready;
  fab_rsp_t [1-1:0] rmw_rsp_flit;
  logic [1-1:0] rmw_rsp_fire_q;

  logic [1-1:0] rmw_din_valid;
  logic [1-1:0] rmw_din_ready;
  fab_data_t [1-1:0] rmw_din_flit;
  logic [1-1:0] rmw_din_fire_q;

  logic [NumHomeSlices-1:0] hs_line_wanted_valid;
  line_addr_t [NumHomeSlices-1:0] hs_line_wanted;
  logic [NumHomeSlices-1:0] hs_stop;
  logic [NumHomeSlices-1:0] hs_stop_ack;

  logic [MaxSockets-1:0] link_tx_valid;
  link_flit_t [MaxSockets-1:0] link_tx_flit;
  logic [MaxSockets-1:0] link_rx_valid;
  link_flit_t [MaxSockets-1:0] link_rx_flit;
  logic [MaxSockets-1:0] link_tx_valid_q;
  link_flit_t [MaxSockets-1:0] link_tx_flit_q;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic apb_done_q;
  logic apb_error_q;
  logic [31:0] apb_rdata_q;
  logic [31:0] prdata_q;
  logic pslverr_q;

  // CAPTURE AT THE CLOCK EDGE
  always @(posedge clk) begin
    cl_req_fire_q <= cl_req_valid & cl_req_ready;
    cl_wb_fire_q <= cl_wb_valid & cl_wb_ready;
    cl_snprsp_fire_q <= cl_snprsp_valid & cl_snprsp_ready;
    cl_dout_fire_q <= cl_dout_valid & cl_dout_ready;
    cl_snp_fire_q <= cl_snp_valid & cl_snp_ready;
    cl_snp_flit_q <= cl_snp_flit;
    cl_rsp_fire_q <= cl_rsp_valid & cl_rsp_ready;
    cl_rsp_flit_q <= cl_rsp_flit;
    cl_din_fire_q <= cl_din_valid & cl_din_ready;
    cl_din_flit_q <= cl_din_flit;
    fc_req_fire_q <= fc_req_valid & fc_req_ready;
    fc_req_flit_q <= fc_req_flit;
    fc_wb_fire_q <= fc_wb_valid & fc_wb_ready;
    fc_wb_flit_q <= fc_wb_flit;
    fc_snprsp_fire_q <= fc_snprsp_valid & fc_snprsp_ready;
    fc_snprsp_flit_q <= fc_snprsp_flit;
    fc_dout_fire_q <= fc_dout_valid & fc_dout_ready;
    fc_dout_flit_q <= fc_dout_flit;
    fc_snp_fire_q <= fc_snp_valid & fc_snp_ready;
    fc_rsp_fire_q <= fc_rsp_valid & fc_rsp_ready;
    fc_din_fire_q <= fc_din_valid & fc_din_ready;
    rp_in_p_fire_q <= rp_in_p_valid & rp_in_p_ready;
    rp_in_np_fire_q <= rp_in_np_valid & rp_in_np_ready;
    rp_in_cpl_fire_q <= rp_in_cpl_valid & rp_in_cpl_ready;
    rp_out_p_fire_q <= rp_out_p_valid & rp_out_p_ready;
    rp_out_p_flit_q <= rp_out_p_flit;
    rp_out_np_fire_q <= rp_out_np_valid & rp_out_np_ready;
    rp_out_np_flit_q <= rp_out_np_flit;
    rp_out_cpl_fire_q <= rp_out_cpl_valid & rp_out_cpl_ready;
    rp_out_cpl_flit_q <= rp_out_cpl_flit;
    fr_req_fire_q <= fr_req_valid & fr_req_ready;
    fr_req_flit_q <= fr_req_flit;
    fr_rsp_fire_q <= fr_rsp_valid & fr_rsp_ready;
    fr_din_fire_q <= fr_din_valid & fr_din_ready;
    fr_tgt_fire_q <= fr_tgt_valid & fr_tgt_ready;
    fr_tgt_rsp_fire_q <= fr_tgt_rsp_valid & fr_tgt_rsp_ready;
    fr_tgt_rsp_flit_q <= fr_tgt_rsp_flit;
    fr_tgt_data_fire_q <= fr_tgt_data_valid & fr_tgt_data_ready;
    fr_tgt_data_flit_q <= fr_tgt_data_flit;
    hs_far_req_fire_q <= hs_far_req_valid & hs_far_req_ready;
    hs_far_rsp_fire_q <= hs_far_rsp_valid & hs_far_rsp_ready;
    hs_far_rsp_flit_q <= hs_far_rsp_flit;
    hs_far_rd_fire_q <= hs_far_rd_valid & hs_far_rd_ready;
    hs_far_rd_flit_q <= hs_far_rd_flit;
    hs_far_rdata_fire_q <= hs_far_rdata_valid & hs_far_rdata_ready;
    hs_far_wb_fire_q <= hs_far_wb_valid & hs_far_wb_ready;
    hs_far_wb_flit_q <= hs_far_wb_flit;
    rmw_req_fire_q <= rmw_req_valid & rmw_req_ready;
    rmw_req_flit_q <= rmw_req_flit;
    rmw_rsp_fire_q <= rmw_rsp_valid & rmw_rsp_ready;
    rmw_din_fire_q <= rmw_din_valid & rmw_din_ready;
    link_tx_valid_q <= link_tx_valid;
    link_tx_flit_q <= link_tx_flit;
    apb_done_q <= psel && penable && pready;
    apb_error_q <= pslverr;
    apb_rdata_q <= prdata;
    prdata_q <= prdata;
    pslverr_q <= pslverr;
  end
endinterface
