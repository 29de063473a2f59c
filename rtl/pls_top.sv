// One socket's copy of the bus-lock and far-atomics unit.
module pls_top
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4,
    parameter bit FAR_ENABLE = 1'b1,
    parameter bit REG_ENABLE = 1'b1,
    parameter bit GROUP_ENABLE = 1'b0,
    localparam int unsigned NumLinks = (NUM_SOCKETS > 4) ? MaxLinks : NUM_SOCKETS
) (
    input logic clk,
    input logic rst_n,

    // STRAPS
    input socket_t socket_id_i,
    input socket_t master_socket_i,
    input group_map_t socket_group_i,
    input group_masters_t group_master_i,
    input link_peers_t link_peer_i,

    // CLUSTER SIDE OF THE CLUSTER PORTS
    input  logic      [NumClusters-1:0] cl_req_valid_i,
    output logic      [NumClusters-1:0] cl_req_ready_o,
    input  fab_req_t  [NumClusters-1:0] cl_req_i,
    input  logic      [NumClusters-1:0] cl_wb_valid_i,
    output logic      [NumClusters-1:0] cl_wb_ready_o,
    input  fab_req_t  [NumClusters-1:0] cl_wb_i,
    input  logic      [NumClusters-1:0] cl_snprsp_valid_i,
    output logic      [NumClusters-1:0] cl_snprsp_ready_o,
    input  fab_rsp_t  [NumClusters-1:0] cl_snprsp_i,
    input  logic      [NumClusters-1:0] cl_dout_valid_i,
    output logic      [NumClusters-1:0] cl_dout_ready_o,
    input  fab_data_t [NumClusters-1:0] cl_dout_i,
    output logic      [NumClusters-1:0] cl_snp_valid_o,
    input  logic      [NumClusters-1:0] cl_snp_ready_i,
    output fab_snp_t  [NumClusters-1:0] cl_snp_o,
    output logic      [NumClusters-1:0] cl_rsp_valid_o,
    input  logic      [NumClusters-1:0] cl_rsp_ready_i,
    output fab_rsp_t  [NumClusters-1:0] cl_rsp_o,
    output logic      [NumClusters-1:0] cl_din_valid_o,
    input  logic      [NumClusters-1:0] cl_din_ready_i,
    output fab_data_t [NumClusters-1:0] cl_din_o,

    // FABRIC SIDE OF THE CLUSTER PORTS
    output logic      [NumClusters-1:0] fc_req_valid_o,
    input  logic      [NumClusters-1:0] fc_req_ready_i,
    output fab_req_t  [NumClusters-1:0] fc_req_o,
    output logic      [NumClusters-1:0] fc_wb_valid_o,
    input  logic      [NumClusters-1:0] fc_wb_ready_i,
    output fab_req_t  [NumClusters-1:0] fc_wb_o,
    output logic      [NumClusters-1:0] fc_snprsp_valid_o,
    input  logic      [NumClusters-1:0] fc_snprsp_ready_i,
    output fab_rsp_t  [NumClusters-1:0] fc_snprsp_o,
    output logic      [NumClusters-1:0] fc_dout_valid_o,
    input  logic      [NumClusters-1:0] fc_dout_ready_i,
    output fab_data_t [NumClusters-1:0] fc_dout_o,
    input  logic      [NumClusters-1:0] fc_snp_valid_i,
    output logic      [NumClusters-1:0] fc_snp_ready_o,
    input  fab_snp_t  [NumClusters-1:0] fc_snp_i,
    input  logic      [NumClusters-1:0] fc_rsp_valid_i,
    output logic      [NumClusters-1:0] fc_rsp_ready_o,
    input  fab_rsp_t  [NumClusters-1:0] fc_rsp_i,
    input  logic      [NumClusters-1:0] fc_din_valid_i,
    output logic      [NumClusters-1:0] fc_din_ready_o,
    input  fab_data_t [NumClusters-1:0] fc_din_i,

    // DEVICE SIDE OF THE ROOT PORTS
    input  logic      [NumRootPorts-1:0] rp_in_p_valid_i,
    output logic      [NumRootPorts-1:0] rp_in_p_ready_o,
    input  pcie_tlp_t [NumRootPorts-1:0] rp_in_p_i,
    input  logic      [NumRootPorts-1:0] rp_in_np_valid_i,
    output logic      [NumRootPorts-1:0] rp_in_np_ready_o,
    input  pcie_tlp_t [NumRootPorts-1:0] rp_in_np_i,
    input  logic      [NumRootPorts-1:0] rp_in_cpl_valid_i,
    output logic      [NumRootPorts-1:0] rp_in_cpl_ready_o,
    input  pcie_tlp_t [NumRootPorts-1:0] rp_in_cpl_i,
    output logic      [NumRootPorts-1:0] rp_out_p_valid_o,
    input  logic      [NumRootPorts-1:0] rp_out_p_ready_i,
    output pcie_tlp_t [NumRootPorts-1:0] rp_out_p_o,
    output logic      [NumRootPorts-1:0] rp_out_np_valid_o,
    input  logic      [NumRootPorts-1:0] rp_out_np_ready_i,
    output pcie_tlp_t [NumRootPorts-1:0] rp_out_np_o,
    output logic      [NumRootPorts-1:0] rp_out_cpl_valid_o,
    input  logic      [NumRootPorts-1:0] rp_out_cpl_ready_i,
    output pcie_tlp_t [NumRootPorts-1:0] rp_out_cpl_o,

    // FABRIC SIDE OF THE ROOT PORTS
    output logic      [NumRootPorts-1:0] fr_req_valid_o,
    input  logic      [NumRootPorts-1:0] fr_req_ready_i,
    output fab_req_t  [NumRootPorts-1:0] fr_req_o,
    input  logic      [NumRootPorts-1:0] fr_rsp_valid_i,
    output logic      [NumRootPorts-1:0] fr_rsp_ready_o,
    input  fab_rsp_t  [NumRootPorts-1:0] fr_rsp_i,
    input  logic      [NumRootPorts-1:0] fr_din_valid_i,
    output logic      [NumRootPorts-1:0] fr_din_ready_o,
    input  fab_data_t [NumRootPorts-1:0] fr_din_i,
    input  logic      [NumRootPorts-1:0] fr_tgt_valid_i,
    output logic      [NumRootPorts-1:0] fr_tgt_ready_o,
    input  fab_req_t  [NumRootPorts-1:0] fr_tgt_i,
    output logic      [NumRootPorts-1:0] fr_tgt_rsp_valid_o,
    input  logic      [NumRootPorts-1:0] fr_tgt_rsp_ready_i,
    output fab_rsp_t  [NumRootPorts-1:0] fr_tgt_rsp_o,
    output logic      [NumRootPorts-1:0] fr_tgt_data_valid_o,
    input  logic      [NumRootPorts-1:0] fr_tgt_data_ready_i,
    output fab_data_t [NumRootPorts-1:0] fr_tgt_data_o,

    // HOME SLICES
    input  logic       [NumHomeSlices-1:0] hs_far_req_valid_i,
    output logic       [NumHomeSlices-1:0] hs_far_req_ready_o,
    input  fab_req_t   [NumHomeSlices-1:0] hs_far_req_i,
    output logic       [NumHomeSlices-1:0] hs_far_rsp_valid_o,
    input  logic       [NumHomeSlices-1:0] hs_far_rsp_ready_i,
    output fab_rsp_t   [NumHomeSlices-1:0] hs_far_rsp_o,
    output logic       [NumHomeSlices-1:0] hs_far_rd_valid_o,
    input  logic       [NumHomeSlices-1:0] hs_far_rd_ready_i,
    output far_rd_t    [NumHomeSlices-1:0] hs_far_rd_o,
    input  logic       [NumHomeSlices-1:0] hs_far_rdata_valid_i,
    output logic       [NumHomeSlices-1:0] hs_far_rdata_ready_o,
    input  far_rdata_t [NumHomeSlices-1:0] hs_far_rdata_i,
    output logic       [NumHomeSlices-1:0] hs_far_wb_valid_o,
    input  logic       [NumHomeSlices-1:0] hs_far_wb_ready_i,
    output far_wb_t    [NumHomeSlices-1:0] hs_far_wb_o,
    input  logic       [NumHomeSlices-1:0] hs_line_wanted_valid_i,
    input  line_addr_t [NumHomeSlices-1:0] hs_line_wanted_i,
    output logic       [NumHomeSlices-1:0] hs_stop_o,
    input  logic       [NumHomeSlices-1:0] hs_stop_ack_i,

    // LOCKED OPERATION REQUESTER PORT
    output logic      rmw_req_valid_o,
    input  logic      rmw_req_ready_i,
    output fab_req_t  rmw_req_o,
    input  logic      rmw_rsp_valid_i,
    output logic      rmw_rsp_ready_o,
    input  fab_rsp_t  rmw_rsp_i,
    input  logic      rmw_din_valid_i,
    output logic      rmw_din_ready_o,
    input  fab_data_t rmw_din_i,

    // INTER-SOCKET LINKS, BY PEER SOCKET UP TO FOUR SOCKETS, BY STRAP ABOVE
    output logic       [NumLinks-1:0] link_tx_valid_o,
    output link_flit_t [NumLinks-1:0] link_tx_flit_o,
    input  logic       [NumLinks-1:0] link_rx_valid_i,
    input  link_flit_t [NumLinks-1:0] link_rx_flit_i,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [        31:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  localparam int unsigned NumProducers = NumMsgProducers + int'(GROUP_ENABLE);

  // SHARED CONNECTIONS
  pls_chan_if #(.T(msg_tx_t)) msg_tx[NumProducers] ();  // into the messenger
  pls_chan_if #(.T(msg_tx_t)) unit_tx[NumMsgProducers] ();  // from the units
  pls_msg_rx_if msg_rx ();
  pls_msg_rx_if unit_rx ();  // every unit but the relay
  pls_linkstat_if linkstat ();
  pls_grant_if grant ();
  pls_budget_if budget ();
  pls_exec_if exec ();
  pls_holder_if holder ();
  pls_watch_if watch ();
  pls_localwd_if localwd ();
  pls_restart_if restart ();
  pls_event_if events ();
  pls_stop_if agent_stop[NumStopAgents] ();
  pls_chan_if #(.T(fab_req_t)) lock_req[NumClusters] ();
  pls_chan_if #(.T(fab_rsp_t)) lock_rsp[NumClusters] ();

  timer_cfg_t                      timers;
  logic                            err_valid;
  tenant_policy_t [NumTenants-1:0] policy;

  // MASTERS
  // The intake, the stop controller and the executor follow this copy's
  // master, and the arbiter, the sequencer, the regulator and the recovery
  // unit's watchdogs follow the system master on master_socket_i.
  socket_t                         local_master;
  socket_t                         link_master;  // the master whose Init the messenger answers
  logic                            relay_active;
  logic                            multi_group;
  socket_mask_t                    children;  // system master's children, own socket included
  socket_mask_t                    relays;  // group masters other than the system master
  group_map_t                      socket_group;
  group_masters_t                  group_masters;
  link_peers_t                     link_peers;
  socket_mask_t                    restart_links;
  logic                            hold_init_ack;

  if (GROUP_ENABLE) begin : g_groups
    pls_topology #(
        .NUM_SOCKETS(NUM_SOCKETS)
    ) u_topology (
        .clk               (clk),
        .rst_n             (rst_n),
        .socket_id         (socket_id_i),
        .system_master     (master_socket_i),
        .socket_group_strap(socket_group_i),
        .group_master_strap(group_master_i),
        .link_peer_strap   (link_peer_i),
        .timers            (timers),
        .exec_idle         (holder.access_idle),
        .msg_rx            (msg_rx),
        .linkstat          (linkstat),
        .unit_rx           (unit_rx),
        .unit_tx           (unit_tx),
        .msg_tx            (msg_tx),
        .local_master      (local_master),
        .link_master       (link_master),
        .relay_active      (relay_active),
        .multi_group       (multi_group),
        .children          (children),
        .relays            (relays),
        .socket_group      (socket_group),
        .group_masters     (group_masters),
        .link_peers        (link_peers),
        .restart_links     (restart_links),
        .hold_init_ack     (hold_init_ack)
    );
  end else begin : g_single
    assign local_master = master_socket_i;
    assign link_master = master_socket_i;
    assign relay_active = 1'b0;
    assign multi_group = 1'b0;
    assign children = '0;
    assign relays = '0;
    assign socket_group = '0;
    assign group_masters = '0;
    assign link_peers = '0;
    assign restart_links = '0;
    assign hold_init_ack = 1'b0;

    assign unit_rx.valid = msg_rx.valid;
    assign unit_rx.msg = msg_rx.msg;
    assign unit_rx.replayed = msg_rx.replayed;

    for (genvar p = 0; p < NumMsgProducers; p++) begin : g_pass
      assign msg_tx[p].valid  = unit_tx[p].valid;
      assign msg_tx[p].flit   = unit_tx[p].flit;
      assign unit_tx[p].ready = msg_tx[p].ready;
    end
  end

  // CLUSTER SHIMS
  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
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

    assign cl_req.valid = cl_req_valid_i[c];
    assign cl_req.flit = cl_req_i[c];
    assign cl_req_ready_o[c] = cl_req.ready;
    assign cl_wb.valid = cl_wb_valid_i[c];
    assign cl_wb.flit = cl_wb_i[c];
    assign cl_wb_ready_o[c] = cl_wb.ready;
    assign cl_snprsp.valid = cl_snprsp_valid_i[c];
    assign cl_snprsp.flit = cl_snprsp_i[c];
    assign cl_snprsp_ready_o[c] = cl_snprsp.ready;
    assign cl_dout.valid = cl_dout_valid_i[c];
    assign cl_dout.flit = cl_dout_i[c];
    assign cl_dout_ready_o[c] = cl_dout.ready;
    assign cl_snp_valid_o[c] = cl_snp.valid;
    assign cl_snp_o[c] = cl_snp.flit;
    assign cl_snp.ready = cl_snp_ready_i[c];
    assign cl_rsp_valid_o[c] = cl_rsp.valid;
    assign cl_rsp_o[c] = cl_rsp.flit;
    assign cl_rsp.ready = cl_rsp_ready_i[c];
    assign cl_din_valid_o[c] = cl_din.valid;
    assign cl_din_o[c] = cl_din.flit;
    assign cl_din.ready = cl_din_ready_i[c];

    assign fc_req_valid_o[c] = fb_req.valid;
    assign fc_req_o[c] = fb_req.flit;
    assign fb_req.ready = fc_req_ready_i[c];
    assign fc_wb_valid_o[c] = fb_wb.valid;
    assign fc_wb_o[c] = fb_wb.flit;
    assign fb_wb.ready = fc_wb_ready_i[c];
    assign fc_snprsp_valid_o[c] = fb_snprsp.valid;
    assign fc_snprsp_o[c] = fb_snprsp.flit;
    assign fb_snprsp.ready = fc_snprsp_ready_i[c];
    assign fc_dout_valid_o[c] = fb_dout.valid;
    assign fc_dout_o[c] = fb_dout.flit;
    assign fb_dout.ready = fc_dout_ready_i[c];
    assign fb_snp.valid = fc_snp_valid_i[c];
    assign fb_snp.flit = fc_snp_i[c];
    assign fc_snp_ready_o[c] = fb_snp.ready;
    assign fb_rsp.valid = fc_rsp_valid_i[c];
    assign fb_rsp.flit = fc_rsp_i[c];
    assign fc_rsp_ready_o[c] = fb_rsp.ready;
    assign fb_din.valid = fc_din_valid_i[c];
    assign fb_din.flit = fc_din_i[c];
    assign fc_din_ready_o[c] = fb_din.ready;

    pls_cshim u_cshim (
        .clk        (clk),
        .rst_n      (rst_n),
        .node       (node_of(socket_id_i, AgentClusterBase + c)),
        .settle_time(timers.settle_time),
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
        .lock_req   (lock_req[c]),
        .lock_rsp   (lock_rsp[c]),
        .stop       (agent_stop[AgentClusterBase+c])
    );
  end

  // ROOT-PORT SHIMS
  for (genvar r = 0; r < NumRootPorts; r++) begin : g_rootport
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

    assign rp_in_p.valid = rp_in_p_valid_i[r];
    assign rp_in_p.flit = rp_in_p_i[r];
    assign rp_in_p_ready_o[r] = rp_in_p.ready;
    assign rp_in_np.valid = rp_in_np_valid_i[r];
    assign rp_in_np.flit = rp_in_np_i[r];
    assign rp_in_np_ready_o[r] = rp_in_np.ready;
    assign rp_in_cpl.valid = rp_in_cpl_valid_i[r];
    assign rp_in_cpl.flit = rp_in_cpl_i[r];
    assign rp_in_cpl_ready_o[r] = rp_in_cpl.ready;
    assign rp_out_p_valid_o[r] = rp_out_p.valid;
    assign rp_out_p_o[r] = rp_out_p.flit;
    assign rp_out_p.ready = rp_out_p_ready_i[r];
    assign rp_out_np_valid_o[r] = rp_out_np.valid;
    assign rp_out_np_o[r] = rp_out_np.flit;
    assign rp_out_np.ready = rp_out_np_ready_i[r];
    assign rp_out_cpl_valid_o[r] = rp_out_cpl.valid;
    assign rp_out_cpl_o[r] = rp_out_cpl.flit;
    assign rp_out_cpl.ready = rp_out_cpl_ready_i[r];

    assign fr_req_valid_o[r] = fb_req.valid;
    assign fr_req_o[r] = fb_req.flit;
    assign fb_req.ready = fr_req_ready_i[r];
    assign fb_rsp.valid = fr_rsp_valid_i[r];
    assign fb_rsp.flit = fr_rsp_i[r];
    assign fr_rsp_ready_o[r] = fb_rsp.ready;
    assign fb_din.valid = fr_din_valid_i[r];
    assign fb_din.flit = fr_din_i[r];
    assign fr_din_ready_o[r] = fb_din.ready;
    assign fb_tgt.valid = fr_tgt_valid_i[r];
    assign fb_tgt.flit = fr_tgt_i[r];
    assign fr_tgt_ready_o[r] = fb_tgt.ready;
    assign fr_tgt_rsp_valid_o[r] = fb_tgt_rsp.valid;
    assign fr_tgt_rsp_o[r] = fb_tgt_rsp.flit;
    assign fb_tgt_rsp.ready = fr_tgt_rsp_ready_i[r];
    assign fr_tgt_data_valid_o[r] = fb_tgt_data.valid;
    assign fr_tgt_data_o[r] = fb_tgt_data.flit;
    assign fb_tgt_data.ready = fr_tgt_data_ready_i[r];

    pls_ioshim u_ioshim (
        .clk        (clk),
        .rst_n      (rst_n),
        .node       (node_of(socket_id_i, AgentRootPortBase + r)),
        .settle_time(timers.settle_time),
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
        .stop       (agent_stop[AgentRootPortBase+r])
    );
  end

  // HOME SLICES
  for (genvar h = 0; h < NumHomeSlices; h++) begin : g_home
    pls_chan_if #(.T(fab_req_t)) far_req ();
    pls_chan_if #(.T(fab_rsp_t)) far_rsp ();

    assign far_req.valid = hs_far_req_valid_i[h];
    assign far_req.flit = hs_far_req_i[h];
    assign hs_far_req_ready_o[h] = far_req.ready;
    assign hs_far_rsp_valid_o[h] = far_rsp.valid;
    assign hs_far_rsp_o[h] = far_rsp.flit;
    assign far_rsp.ready = hs_far_rsp_ready_i[h];

    // Home slices stop their own traffic through their own handshake
    assign hs_stop_o[h] = agent_stop[AgentHomeBase+h].stop;
    assign agent_stop[AgentHomeBase+h].ack = hs_stop_ack_i[h];
    assign agent_stop[AgentHomeBase+h].flush_done = 1'b1;
    assign agent_stop[AgentHomeBase+h].debt = 1'b0;

    if (FAR_ENABLE) begin : g_far
      pls_chan_if #(.T(far_rd_t)) far_rd ();
      pls_chan_if #(.T(far_rdata_t)) far_rdata ();
      pls_chan_if #(.T(far_wb_t)) far_wb ();

      assign hs_far_rd_valid_o[h] = far_rd.valid;
      assign hs_far_rd_o[h] = far_rd.flit;
      assign far_rd.ready = hs_far_rd_ready_i[h];
      assign far_rdata.valid = hs_far_rdata_valid_i[h];
      assign far_rdata.flit = hs_far_rdata_i[h];
      assign hs_far_rdata_ready_o[h] = far_rdata.ready;
      assign hs_far_wb_valid_o[h] = far_wb.valid;
      assign hs_far_wb_o[h] = far_wb.flit;
      assign far_wb.ready = hs_far_wb_ready_i[h];

      pls_far u_far (
          .clk              (clk),
          .rst_n            (rst_n),
          .node             (node_of(socket_id_i, AgentFarBase + h)),
          .far_req          (far_req),
          .far_rsp          (far_rsp),
          .far_rd           (far_rd),
          .far_rdata        (far_rdata),
          .far_wb           (far_wb),
          .line_wanted_valid(hs_line_wanted_valid_i[h]),
          .line_wanted      (hs_line_wanted_i[h])
      );
    end else begin : g_far_off
      // Every far atomic is answered unsupported and the home is never read
      pls_far_reject u_far_reject (
          .clk    (clk),
          .rst_n  (rst_n),
          .node   (node_of(socket_id_i, AgentFarBase + h)),
          .far_req(far_req),
          .far_rsp(far_rsp)
      );

      assign hs_far_rd_valid_o[h] = 1'b0;
      assign hs_far_rd_o[h] = '0;
      assign hs_far_rdata_ready_o[h] = 1'b1;
      assign hs_far_wb_valid_o[h] = 1'b0;
      assign hs_far_wb_o[h] = '0;
    end
  end

  // LOCK INTAKE
  pls_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id_i),
      .master_socket(local_master),
      .policy       (policy),
      .lock_req     (lock_req),
      .lock_rsp     (lock_rsp),
      .msg_tx       (unit_tx[ProducerIntake]),
      .msg_rx       (unit_rx),
      .linkstat     (linkstat),
      .exec         (exec),
      .events       (events)
  );

  // MESSENGER
  pls_xmsg #(
      .NUM_SOCKETS  (NUM_SOCKETS),
      .NUM_LINKS    (NumLinks),
      .NUM_PRODUCERS(NumProducers)
  ) u_xmsg (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id_i),
      .master_socket(link_master),
      .exec_idle    (holder.access_idle),
      .timers       (timers),
      .link_peers   (link_peers),
      .restart_links(restart_links),
      .hold_init_ack(hold_init_ack),
      .restart      (restart),
      .msg_tx       (msg_tx),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .link_tx_valid(link_tx_valid_o),
      .link_tx_flit (link_tx_flit_o),
      .link_rx_valid(link_rx_valid_i),
      .link_rx_flit (link_rx_flit_i)
  );

  // ARBITER
  pls_arb #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id_i),
      .master_socket(master_socket_i),
      .msg_rx       (unit_rx),
      .msg_tx       (unit_tx[ProducerArb]),
      .grant        (grant),
      .budget       (budget)
  );

  // SEQUENCER AND LOCAL STOP CONTROLLER
  pls_quiesce #(
      .NUM_SOCKETS (NUM_SOCKETS),
      .GROUP_ENABLE(GROUP_ENABLE)
  ) u_quiesce (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id_i),
      .master_socket(master_socket_i),
      .local_master (local_master),
      .relay_active (relay_active),
      .children     (children),
      .relays       (relays),
      .socket_group (socket_group),
      .group_masters(group_masters),
      .timers       (timers),
      .msg_rx       (unit_rx),
      .seq_msg_tx   (unit_tx[ProducerSeq]),
      .local_msg_tx (unit_tx[ProducerLocal]),
      .grant        (grant),
      .budget       (budget),
      .watch        (watch),
      .linkstat     (linkstat),
      .agent_stop   (agent_stop),
      .holder       (holder),
      .localwd      (localwd),
      .restart      (restart),
      .seq_events   (events),
      .local_events (events)
  );

  // LOCKED OPERATION EXECUTOR
  pls_chan_if #(.T(fab_req_t)) rmw_req ();
  pls_chan_if #(.T(fab_rsp_t)) rmw_rsp ();
  pls_chan_if #(.T(fab_data_t)) rmw_din ();

  assign rmw_req_valid_o = rmw_req.valid;
  assign rmw_req_o = rmw_req.flit;
  assign rmw_req.ready = rmw_req_ready_i;
  assign rmw_rsp.valid = rmw_rsp_valid_i;
  assign rmw_rsp.flit = rmw_rsp_i;
  assign rmw_rsp_ready_o = rmw_rsp.ready;
  assign rmw_din.valid = rmw_din_valid_i;
  assign rmw_din.flit = rmw_din_i;
  assign rmw_din_ready_o = rmw_din.ready;

  pls_rmw u_rmw (
      .clk           (clk),
      .rst_n         (rst_n),
      .socket_id     (socket_id_i),
      .master_socket (local_master),
      .access_timeout(timers.access_timeout),
      .exec          (exec),
      .msg_rx        (unit_rx),
      .msg_tx        (unit_tx[ProducerRmw]),
      .holder        (holder),
      .events        (events),
      .fb_req        (rmw_req),
      .fb_rsp        (rmw_rsp),
      .fb_din        (rmw_din)
  );

  // REGISTERS
  pls_regcfg_if regcfg ();
  logic        [NumHomeSlices-1:0] far_rsp_taken;
  rsp_status_e [NumHomeSlices-1:0] far_rsp_status;

  assign far_rsp_taken = hs_far_rsp_valid_o & hs_far_rsp_ready_i;

  always_comb begin
    for (int unsigned h = 0; h < NumHomeSlices; h++) begin
      far_rsp_status[h] = hs_far_rsp_o[h].status;
    end
  end

  pls_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel_i),
      .penable       (penable_i),
      .pwrite        (pwrite_i),
      .paddr         (paddr_i),
      .pwdata        (pwdata_i),
      .pstrb         (pstrb_i),
      .prdata        (prdata_o),
      .pready        (pready_o),
      .pslverr       (pslverr_o),
      .timers        (timers),
      .policy        (policy),
      .regcfg        (regcfg),
      .events        (events),
      .budget        (budget),
      .linkstat      (linkstat),
      .far_rsp_taken (far_rsp_taken),
      .far_rsp_status(far_rsp_status),
      .irq           (irq_o)
  );

  pls_reg #(
      .ENABLE(REG_ENABLE)
  ) u_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .budget(budget),
      .regcfg(regcfg)
  );

  // RECOVERY
  pls_ras #(
      .GROUP_ENABLE(GROUP_ENABLE)
  ) u_ras (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id_i),
      .master_socket(master_socket_i),
      .multi_group  (multi_group),
      .relays       (relays),
      .timers       (timers),
      .watch        (watch),
      .localwd      (localwd),
      .linkstat     (linkstat),
      .holder       (holder),
      .msg_rx       (unit_rx),
      .events       (events),
      .err_valid    (err_valid)
  );

endmodule
