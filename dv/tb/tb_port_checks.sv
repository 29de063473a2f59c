module tb_port_checks (
    tb_socket_if sif
);
  import pls_pkg::*;

  // HELD UNTIL ACCEPTED
  // A copy's own outputs keep valid and flit stable until the transfer.
  for (genvar i = 0; i < NumClusters; i++) begin : g_cl_snp_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.cl_snp_valid[i] && !sif.cl_snp_ready[i] |=> sif.cl_snp_valid[i] && $stable(
        sif.cl_snp_flit[i]
    ))
    else
      $error("cl_snp[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_cl_rsp_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.cl_rsp_valid[i] && !sif.cl_rsp_ready[i] |=> sif.cl_rsp_valid[i] && $stable(
        sif.cl_rsp_flit[i]
    ))
    else
      $error("cl_rsp[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_cl_din_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.cl_din_valid[i] && !sif.cl_din_ready[i] |=> sif.cl_din_valid[i] && $stable(
        sif.cl_din_flit[i]
    ))
    else
      $error("cl_din[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_fc_req_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fc_req_valid[i] && !sif.fc_req_ready[i] |=> sif.fc_req_valid[i] && $stable(
        sif.fc_req_flit[i]
    ))
    else
      $error("fc_req[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_fc_wb_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fc_wb_valid[i] && !sif.fc_wb_ready[i] |=> sif.fc_wb_valid[i] && $stable(
        sif.fc_wb_flit[i]
    ))
    else
      $error("fc_wb[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_fc_snprsp_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fc_snprsp_valid[i] && !sif.fc_snprsp_ready[i] |=> sif.fc_snprsp_valid[i] && $stable(
        sif.fc_snprsp_flit[i]
    ))
    else
      $error(
          "fc_snprsp[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumClusters; i++) begin : g_fc_dout_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fc_dout_valid[i] && !sif.fc_dout_ready[i] |=> sif.fc_dout_valid[i] && $stable(
        sif.fc_dout_flit[i]
    ))
    else
      $error("fc_dout[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_rp_out_p_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.rp_out_p_valid[i] && !sif.rp_out_p_ready[i] |=> sif.rp_out_p_valid[i] && $stable(
        sif.rp_out_p_flit[i]
    ))
    else
      $error(
          "rp_out_p[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_rp_out_np_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.rp_out_np_valid[i] && !sif.rp_out_np_ready[i] |=> sif.rp_out_np_valid[i] && $stable(
        sif.rp_out_np_flit[i]
    ))
    else
      $error(
          "rp_out_np[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_rp_out_cpl_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.rp_out_cpl_valid[i] && !sif.rp_out_cpl_ready[i] |=> sif.rp_out_cpl_valid[i] && $stable(
        sif.rp_out_cpl_flit[i]
    ))
    else
      $error(
          "rp_out_cpl[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_fr_req_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fr_req_valid[i] && !sif.fr_req_ready[i] |=> sif.fr_req_valid[i] && $stable(
        sif.fr_req_flit[i]
    ))
    else
      $error("fr_req[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_fr_tgt_rsp_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fr_tgt_rsp_valid[i] && !sif.fr_tgt_rsp_ready[i] |=> sif.fr_tgt_rsp_valid[i] && $stable(
        sif.fr_tgt_rsp_flit[i]
    ))
    else
      $error(
          "fr_tgt_rsp[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumRootPorts; i++) begin : g_fr_tgt_data_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.fr_tgt_data_valid[i] && !sif.fr_tgt_data_ready[i] |=> sif.fr_tgt_data_valid[i] && $stable(
        sif.fr_tgt_data_flit[i]
    ))
    else
      $error(
          "fr_tgt_data[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumHomeSlices; i++) begin : g_hs_far_rsp_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.hs_far_rsp_valid[i] && !sif.hs_far_rsp_ready[i] |=> sif.hs_far_rsp_valid[i] && $stable(
        sif.hs_far_rsp_flit[i]
    ))
    else
      $error(
          "hs_far_rsp[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumHomeSlices; i++) begin : g_hs_far_rd_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.hs_far_rd_valid[i] && !sif.hs_far_rd_ready[i] |=> sif.hs_far_rd_valid[i] && $stable(
        sif.hs_far_rd_flit[i]
    ))
    else
      $error(
          "hs_far_rd[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < NumHomeSlices; i++) begin : g_hs_far_wb_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.hs_far_wb_valid[i] && !sif.hs_far_wb_ready[i] |=> sif.hs_far_wb_valid[i] && $stable(
        sif.hs_far_wb_flit[i]
    ))
    else
      $error(
          "hs_far_wb[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id
      );
  end

  for (genvar i = 0; i < 1; i++) begin : g_rmw_req_hold
    assert property (@(posedge sif.clk) disable iff (!sif.rst_n)
        sif.rmw_req_valid[i] && !sif.rmw_req_ready[i] |=> sif.rmw_req_valid[i] && $stable(
        sif.rmw_req_flit[i]
    ))
    else
      $error("rmw_req[%0d] of socket %0d dropped or changed before the transfer", i, sif.socket_id);
  end

  // NO TRANSFER IN RESET
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.cl_req_valid & sif.cl_req_ready) == '0)
  else $error("cl_req of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.cl_wb_valid & sif.cl_wb_ready) == '0)
  else $error("cl_wb of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.cl_snprsp_valid & sif.cl_snprsp_ready) == '0)
  else $error("cl_snprsp of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.cl_dout_valid & sif.cl_dout_ready) == '0)
  else $error("cl_dout of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fc_snp_valid & sif.fc_snp_ready) == '0)
  else $error("fc_snp of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fc_rsp_valid & sif.fc_rsp_ready) == '0)
  else $error("fc_rsp of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fc_din_valid & sif.fc_din_ready) == '0)
  else $error("fc_din of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.rp_in_p_valid & sif.rp_in_p_ready) == '0)
  else $error("rp_in_p of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.rp_in_np_valid & sif.rp_in_np_ready) == '0)
  else $error("rp_in_np of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.rp_in_cpl_valid & sif.rp_in_cpl_ready) == '0)
  else $error("rp_in_cpl of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fr_rsp_valid & sif.fr_rsp_ready) == '0)
  else $error("fr_rsp of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fr_din_valid & sif.fr_din_ready) == '0)
  else $error("fr_din of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.fr_tgt_valid & sif.fr_tgt_ready) == '0)
  else $error("fr_tgt of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.hs_far_req_valid & sif.hs_far_req_ready) == '0)
  else $error("hs_far_req of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.hs_far_rdata_valid & sif.hs_far_rdata_ready) == '0)
  else $error("hs_far_rdata of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.rmw_rsp_valid & sif.rmw_rsp_ready) == '0)
  else $error("rmw_rsp of socket %0d accepted a transfer in reset", sif.socket_id);
  assert property (@(posedge sif.clk) !sif.rst_n |-> (sif.rmw_din_valid & sif.rmw_din_ready) == '0)
  else $error("rmw_din of socket %0d accepted a transfer in reset", sif.socket_id);
endmodule
