module tb_top;
  import pls_pkg::*;
  import tb_pkg::*;

  parameter int unsigned NUM_SOCKETS = 4;
  parameter bit FAR_ENABLE = 1'b1;
  parameter bit REG_ENABLE = 1'b1;

  // Above four sockets a copy has MaxLinks ports named by its link_peer_i strap.
  localparam int unsigned LinkPorts = NUM_SOCKETS > MaxGroupSockets ? MaxLinks : NUM_SOCKETS;

  logic clk;
  socket_t master_socket;
  tb_env env;
  tb_test test;
  virtual tb_socket_if socket_vif[MaxSockets];
  event stepped;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SOCKETS
  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_socket
    tb_socket_if sif (.clk(clk));

    assign sif.socket_id = socket_t'(s);
    assign sif.master_socket = master_socket;
`ifndef TB_GROUPS
    assign sif.up_socket = master_socket;
    assign sif.up_port = master_socket;
    assign sif.socket_group = '0;
    assign sif.group_master = '0;
    assign sif.link_peer = '0;
`endif

    pls_top #(
        .NUM_SOCKETS (NUM_SOCKETS),
        .FAR_ENABLE  (FAR_ENABLE),
`ifdef TB_GROUPS
        .GROUP_ENABLE(1'b1),
`endif
        .REG_ENABLE  (REG_ENABLE)
    ) u_top (
        .clk(clk),
        .rst_n(sif.rst_n),
        .socket_id_i(sif.socket_id),
        .master_socket_i(sif.master_socket),
`ifdef TB_GROUPS
        .socket_group_i(sif.socket_group),
        .group_master_i(sif.group_master),
        .link_peer_i(sif.link_peer),
`endif
        .cl_req_valid_i(sif.cl_req_valid),
        .cl_req_ready_o(sif.cl_req_ready),
        .cl_req_i(sif.cl_req_flit),
        .cl_wb_valid_i(sif.cl_wb_valid),
        .cl_wb_ready_o(sif.cl_wb_ready),
        .cl_wb_i(sif.cl_wb_flit),
        .cl_snprsp_valid_i(sif.cl_snprsp_valid),
        .cl_snprsp_ready_o(sif.cl_snprsp_ready),
        .cl_snprsp_i(sif.cl_snprsp_flit),
        .cl_dout_valid_i(sif.cl_dout_valid),
        .cl_dout_ready_o(sif.cl_dout_ready),
        .cl_dout_i(sif.cl_dout_flit),
        .cl_snp_valid_o(sif.cl_snp_valid),
        .cl_snp_ready_i(sif.cl_snp_ready),
        .cl_snp_o(sif.cl_snp_flit),
        .cl_rsp_valid_o(sif.cl_rsp_valid),
        .cl_rsp_ready_i(sif.cl_rsp_ready),
        .cl_rsp_o(sif.cl_rsp_flit),
        .cl_din_valid_o(sif.cl_din_valid),
        .cl_din_ready_i(sif.cl_din_ready),
        .cl_din_o(sif.cl_din_flit),
        .fc_req_valid_o(sif.fc_req_valid),
        .fc_req_ready_i(sif.fc_req_ready),
        .fc_req_o(sif.fc_req_flit),
        .fc_wb_valid_o(sif.fc_wb_valid),
        .fc_wb_ready_i(sif.fc_wb_ready),
        .fc_wb_o(sif.fc_wb_flit),
        .fc_snprsp_valid_o(sif.fc_snprsp_valid),
        .fc_snprsp_ready_i(sif.fc_snprsp_ready),
        .fc_snprsp_o(sif.fc_snprsp_flit),
        .fc_dout_valid_o(sif.fc_dout_valid),
        .fc_dout_ready_i(sif.fc_dout_ready),
        .fc_dout_o(sif.fc_dout_flit),
        .fc_snp_valid_i(sif.fc_snp_valid),
        .fc_snp_ready_o(sif.fc_snp_ready),
        .fc_snp_i(sif.fc_snp_flit),
        .fc_rsp_valid_i(sif.fc_rsp_valid),
        .fc_rsp_ready_o(sif.fc_rsp_ready),
        .fc_rsp_i(sif.fc_rsp_flit),
        .fc_din_valid_i(sif.fc_din_valid),
        .fc_din_ready_o(sif.fc_din_ready),
        .fc_din_i(sif.fc_din_flit),
        .rp_in_p_valid_i(sif.rp_in_p_valid),
        .rp_in_p_ready_o(sif.rp_in_p_ready),
        .rp_in_p_i(sif.rp_in_p_flit),
        .rp_in_np_valid_i(sif.rp_in_np_valid),
        .rp_in_np_ready_o(sif.rp_in_np_ready),
        .rp_in_np_i(sif.rp_in_np_flit),
        .rp_in_cpl_valid_i(sif.rp_in_cpl_valid),
        .rp_in_cpl_ready_o(sif.rp_in_cpl_ready),
        .rp_in_cpl_i(sif.rp_in_cpl_flit),
        .rp_out_p_valid_o(sif.rp_out_p_valid),
        .rp_out_p_ready_i(sif.rp_out_p_ready),
        .rp_out_p_o(sif.rp_out_p_flit),
        .rp_out_np_valid_o(sif.rp_out_np_valid),
        .rp_out_np_ready_i(sif.rp_out_np_ready),
        .rp_out_np_o(sif.rp_out_np_flit),
        .rp_out_cpl_valid_o(sif.rp_out_cpl_valid),
        .rp_out_cpl_ready_i(sif.rp_out_cpl_ready),
        .rp_out_cpl_o(sif.rp_out_cpl_flit),
        .fr_req_valid_o(sif.fr_req_valid),
        .fr_req_ready_i(sif.fr_req_ready),
        .fr_req_o(sif.fr_req_flit),
        .fr_rsp_valid_i(sif.fr_rsp_valid),
        .fr_rsp_ready_o(sif.fr_rsp_ready),
        .fr_rsp_i(sif.fr_rsp_flit),
        .fr_din_valid_i(sif.fr_din_valid),
        .fr_din_ready_o(sif.fr_din_ready),
        .fr_din_i(sif.fr_din_flit),
        .fr_tgt_valid_i(sif.fr_tgt_valid),
        .fr_tgt_ready_o(sif.fr_tgt_ready),
        .fr_tgt_i(sif.fr_tgt_flit),
        .fr_tgt_rsp_valid_o(sif.fr_tgt_rsp_valid),
        .fr_tgt_rsp_ready_i(sif.fr_tgt_rsp_ready),
        .fr_tgt_rsp_o(sif.fr_tgt_rsp_flit),
        .fr_tgt_data_valid_o(sif.fr_tgt_data_valid),
        .fr_tgt_data_ready_i(sif.fr_tgt_data_ready),
        .fr_tgt_data_o(sif.fr_tgt_data_flit),
        .hs_far_req_valid_i(sif.hs_far_req_valid),
        .hs_far_req_ready_o(sif.hs_far_req_ready),
        .hs_far_req_i(sif.hs_far_req_flit),
        .hs_far_rsp_valid_o(sif.hs_far_rsp_valid),
        .hs_far_rsp_ready_i(sif.hs_far_rsp_ready),
        .hs_far_rsp_o(sif.hs_far_rsp_flit),
        .hs_far_rd_valid_o(sif.hs_far_rd_valid),
        .hs_far_rd_ready_i(sif.hs_far_rd_ready),
        .hs_far_rd_o(sif.hs_far_rd_flit),
        .hs_far_rdata_valid_i(sif.hs_far_rdata_valid),
        .hs_far_rdata_ready_o(sif.hs_far_rdata_ready),
        .hs_far_rdata_i(sif.hs_far_rdata_flit),
        .hs_far_wb_valid_o(sif.hs_far_wb_valid),
        .hs_far_wb_ready_i(sif.hs_far_wb_ready),
        .hs_far_wb_o(sif.hs_far_wb_flit),
        .rmw_req_valid_o(sif.rmw_req_valid[0]),
        .rmw_req_ready_i(sif.rmw_req_ready[0]),
        .rmw_req_o(sif.rmw_req_flit[0]),
        .rmw_rsp_valid_i(sif.rmw_rsp_valid[0]),
        .rmw_rsp_ready_o(sif.rmw_rsp_ready[0]),
        .rmw_rsp_i(sif.rmw_rsp_flit[0]),
        .rmw_din_valid_i(sif.rmw_din_valid[0]),
        .rmw_din_ready_o(sif.rmw_din_ready[0]),
        .rmw_din_i(sif.rmw_din_flit[0]),
        .hs_line_wanted_valid_i(sif.hs_line_wanted_valid),
        .hs_line_wanted_i(sif.hs_line_wanted),
        .hs_stop_o(sif.hs_stop),
        .hs_stop_ack_i(sif.hs_stop_ack),
        .link_tx_valid_o(sif.link_tx_valid[LinkPorts-1:0]),
        .link_tx_flit_o(sif.link_tx_flit[LinkPorts-1:0]),
        .link_rx_valid_i(sif.link_rx_valid[LinkPorts-1:0]),
        .link_rx_flit_i(sif.link_rx_flit[LinkPorts-1:0]),
        .psel_i(sif.psel),
        .penable_i(sif.penable),
        .pwrite_i(sif.pwrite),
        .paddr_i(sif.paddr),
        .pwdata_i(sif.pwdata),
        .pstrb_i(sif.pstrb),
        .pprot_i(sif.pprot),
        .prdata_o(sif.prdata),
        .pready_o(sif.pready),
        .pslverr_o(sif.pslverr),
        .irq_o(sif.irq)
    );

    if (LinkPorts < MaxSockets) begin : g_unused_links
      assign sif.link_tx_valid[MaxSockets-1:LinkPorts] = '0;
      assign sif.link_tx_flit[MaxSockets-1:LinkPorts]  = '0;
    end

    // copy of the driven flits after each step
    always @(stepped) begin
      sif.cl_req_flit = env.drive_cl_req[s];
      sif.cl_wb_flit = env.drive_cl_wb[s];
      sif.cl_snprsp_flit = env.drive_cl_snprsp[s];
      sif.cl_dout_flit = env.drive_cl_dout[s];
      sif.fc_snp_flit = env.drive_fc_snp[s];
      sif.fc_rsp_flit = env.drive_fc_rsp[s];
      sif.fc_din_flit = env.drive_fc_din[s];
      sif.rp_in_p_flit = env.drive_rp_in_p[s];
      sif.rp_in_np_flit = env.drive_rp_in_np[s];
      sif.rp_in_cpl_flit = env.drive_rp_in_cpl[s];
      sif.fr_rsp_flit = env.drive_fr_rsp[s];
      sif.fr_din_flit = env.drive_fr_din[s];
      sif.fr_tgt_flit = env.drive_fr_tgt[s];
      sif.hs_far_req_flit = env.drive_hs_far_req[s];
      sif.hs_far_rdata_flit = env.drive_hs_far_rdata[s];
      sif.rmw_rsp_flit = env.drive_rmw_rsp[s];
      sif.rmw_din_flit = env.drive_rmw_din[s];
      sif.link_rx_flit = env.drive_link_rx[s];
    end

    // register writes for the coverage shadows and the model's timers
    always @(posedge clk)
      if (env != null && sif.psel && sif.penable && sif.pready && sif.pwrite && !sif.pslverr) begin
        env.fcov.apb_write(s, int'(sif.paddr), sif.pwdata, sif.pstrb);
        env.model.apb_write(s, int'(sif.paddr), sif.pwdata, sif.pstrb);
      end

    tb_port_checks u_port_checks (.sif(sif));
    tb_abort_order u_abort_order (.sif(sif));

    // inputs idle from time zero, before the first step
    initial begin
      sif.rst_n = 1'b0;
      sif.cl_req_valid = '0;
      sif.cl_req_flit = '0;
      sif.cl_wb_valid = '0;
      sif.cl_wb_flit = '0;
      sif.cl_snprsp_valid = '0;
      sif.cl_snprsp_flit = '0;
      sif.cl_dout_valid = '0;
      sif.cl_dout_flit = '0;
      sif.cl_snp_ready = '0;
      sif.cl_rsp_ready = '0;
      sif.cl_din_ready = '0;
      sif.fc_req_ready = '0;
      sif.fc_wb_ready = '0;
      sif.fc_snprsp_ready = '0;
      sif.fc_dout_ready = '0;
      sif.fc_snp_valid = '0;
      sif.fc_snp_flit = '0;
      sif.fc_rsp_valid = '0;
      sif.fc_rsp_flit = '0;
      sif.fc_din_valid = '0;
      sif.fc_din_flit = '0;
      sif.rp_in_p_valid = '0;
      sif.rp_in_p_flit = '0;
      sif.rp_in_np_valid = '0;
      sif.rp_in_np_flit = '0;
      sif.rp_in_cpl_valid = '0;
      sif.rp_in_cpl_flit = '0;
      sif.rp_out_p_ready = '0;
      sif.rp_out_np_ready = '0;
      sif.rp_out_cpl_ready = '0;
      sif.fr_req_ready = '0;
      sif.fr_rsp_valid = '0;
      sif.fr_rsp_flit = '0;
      sif.fr_din_valid = '0;
      sif.fr_din_flit = '0;
      sif.fr_tgt_valid = '0;
      sif.fr_tgt_flit = '0;
      sif.fr_tgt_rsp_ready = '0;
      sif.fr_tgt_data_ready = '0;
      sif.hs_far_req_valid = '0;
      sif.hs_far_req_flit = '0;
      sif.hs_far_rsp_ready = '0;
      sif.hs_far_rd_ready = '0;
      sif.hs_far_rdata_valid = '0;
      sif.hs_far_rdata_flit = '0;
      sif.hs_far_wb_ready = '0;
      sif.rmw_req_ready = '0;
      sif.rmw_rsp_valid = '0;
      sif.rmw_rsp_flit = '0;
      sif.rmw_din_valid = '0;
      sif.rmw_din_flit = '0;
      sif.hs_line_wanted_valid = '0;
      sif.hs_line_wanted = '0;
      sif.hs_stop_ack = '0;
      sif.link_rx_valid = '0;
      sif.link_rx_flit = '0;
      sif.psel = 1'b0;
      sif.penable = 1'b0;
      sif.pwrite = 1'b0;
      sif.paddr = '0;
      sif.pwdata = '0;
      sif.pstrb = '0;
      sif.pprot = '0;
      socket_vif[s] = sif;
    end
  end

  // GROUP STRAPS
  // Unused link ports name the copy's own socket.
  function automatic void strap_groups(int unsigned s);
    virtual tb_socket_if v;
    v = socket_vif[s];
    v.socket_group = '0;
    for (int i = 0; i < NUM_SOCKETS; i++) v.socket_group[i] = env.cfg.group_of[i] != 0;
    for (int g = 0; g < MaxGroups; g++) v.group_master[g] = socket_t'(env.cfg.group_master[g]);
    for (int p = 0; p < MaxLinks; p++) v.link_peer[p] = socket_t'(s);
    for (int d = 0; d < NUM_SOCKETS; d++)
    if (env.cfg.linked(s, d)) v.link_peer[env.cfg.port_of(s, d)] = socket_t'(d);
    v.up_socket = socket_t'(env.cfg.up_of(s));
    v.up_port   = socket_t'(s == env.cfg.up_of(s) ? s : env.cfg.port_of(s, env.cfg.up_of(s)));
  endfunction

  // TEST
  initial begin
    int unsigned seed;
    int unsigned master;
    string test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("master=%d", master)) master = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_lock";
`ifdef TB_GROUPS
    master = 0;
`endif
    master_socket = socket_t'(master);
    process::self().srandom(seed);

    #1;
`ifdef TB_GROUPS
    env = new(NUM_SOCKETS, master, seed, test_name, 1'b1);
    for (int s = 0; s < NUM_SOCKETS; s++) strap_groups(s);
`else
    env = new(NUM_SOCKETS, master, seed, test_name);
`endif
    env.cfg.reg_enable = REG_ENABLE;
    for (int s = 0; s < NUM_SOCKETS; s++) env.vif[s] = socket_vif[s];
    env.configure_far(FAR_ENABLE);
    test = new(env);
    test.run();
    $finish;
  end

  always @(negedge clk)
    if (env != null && env.started) begin
      env.step();
      ->stepped;
    end

endmodule
