// Present the head of a delay queue on a testbench-driven channel
`define TB_PRESENT_DQ(VIF, CH, IDX, Q) \
  if (!VIF.CH``_valid[IDX] && Q.ready(cycle) && !gap()) begin \
    VIF.CH``_valid[IDX] = 1'b1; \
    drive_``CH[s][IDX] = Q.front(); \
  end

// Present the head of a plain queue
`define TB_PRESENT_Q(VIF, CH, IDX, Q) \
  if (!VIF.CH``_valid[IDX] && Q.size() != 0 && !gap()) begin \
    VIF.CH``_valid[IDX] = 1'b1; \
    drive_``CH[s][IDX] = Q[0]; \
  end

// System environment: models of every agent around the copies, the fabric
// router, the links and the reference model, advanced once per cycle.
class tb_env;
  tb_cfg cfg;
  virtual tb_socket_if vif[MaxSockets];
  tb_memory mem;
  tb_ref model;
  tb_fcov fcov;
  longint req_offer_cycle[MaxSockets][NumClusters];  // cycle a cluster request was first offered
  tb_cluster clusters[MaxSockets][NumClusters];
  tb_device devices[MaxSockets][NumRootPorts];
  tb_home homes[MaxSockets][NumHomeSlices];
  tb_link links[MaxSockets][MaxSockets];

  // FABRIC DESTINATION QUEUES
  tb_delay_q #(fab_snp_t) fc_snp_q[MaxSockets][NumClusters];
  tb_delay_q #(fab_rsp_t) fc_rsp_q[MaxSockets][NumClusters];
  tb_delay_q #(fab_data_t) fc_din_q[MaxSockets][NumClusters];
  tb_delay_q #(fab_rsp_t) fr_rsp_q[MaxSockets][NumRootPorts];
  tb_delay_q #(fab_data_t) fr_din_q[MaxSockets][NumRootPorts];
  tb_delay_q #(fab_req_t) fr_tgt_q[MaxSockets][NumRootPorts];
  tb_delay_q #(fab_req_t) far_req_q[MaxSockets][NumHomeSlices];
  tb_delay_q #(fab_rsp_t) rmw_rsp_q[MaxSockets];
  tb_delay_q #(fab_data_t) rmw_din_q[MaxSockets];

  // PASS-THROUGH SCOREBOARDS OF THE CLUSTER PORTS
  tb_expect_q #(fab_req_t) expect_fc_req[MaxSockets][NumClusters];
  tb_expect_q #(fab_req_t) expect_fc_wb[MaxSockets][NumClusters];
  tb_expect_q #(fab_rsp_t) expect_fc_snprsp[MaxSockets][NumClusters];
  tb_expect_q #(fab_data_t) expect_fc_dout[MaxSockets][NumClusters];
  tb_expect_q #(fab_snp_t) expect_cl_snp[MaxSockets][NumClusters];
  tb_expect_q #(fab_rsp_t) expect_cl_rsp[MaxSockets][NumClusters];
  tb_expect_q #(fab_data_t) expect_cl_din[MaxSockets][NumClusters];

  // FLITS DRIVEN INTO THE COPIES
  // Kept out of the virtual interface and copied by the top level after each step,
  // because a wide signal written through a virtual interface is compared on every
  // evaluation.
  fab_req_t [NumClusters-1:0] drive_cl_req[MaxSockets];
  fab_req_t [NumClusters-1:0] drive_cl_wb[MaxSockets];
  fab_rsp_t [NumClusters-1:0] drive_cl_snprsp[MaxSockets];
  fab_data_t [NumClusters-1:0] drive_cl_dout[MaxSockets];
  fab_snp_t [NumClusters-1:0] drive_fc_snp[MaxSockets];
  fab_rsp_t [NumClusters-1:0] drive_fc_rsp[MaxSockets];
  fab_data_t [NumClusters-1:0] drive_fc_din[MaxSockets];
  pcie_tlp_t [NumRootPorts-1:0] drive_rp_in_p[MaxSockets];
  pcie_tlp_t [NumRootPorts-1:0] drive_rp_in_np[MaxSockets];
  pcie_tlp_t [NumRootPorts-1:0] drive_rp_in_cpl[MaxSockets];
  fab_rsp_t [NumRootPorts-1:0] drive_fr_rsp[MaxSockets];
  fab_data_t [NumRootPorts-1:0] drive_fr_din[MaxSockets];
  fab_req_t [NumRootPorts-1:0] drive_fr_tgt[MaxSockets];
  fab_req_t [NumHomeSlices-1:0] drive_hs_far_req[MaxSockets];
  far_rdata_t [NumHomeSlices-1:0] drive_hs_far_rdata[MaxSockets];
  fab_rsp_t [1-1:0] drive_rmw_rsp[MaxSockets];
  fab_data_t [1-1:0] drive_rmw_din[MaxSockets];
  link_flit_t [MaxSockets-1:0] drive_link_rx[MaxSockets];

  longint cycle = 0;
  bit started = 1'b0;
  bit finished = 1'b0;
  bit in_reset[MaxSockets];
  longint reset_release[MaxSockets];
  int unsigned errors = 0;
  string first_error = "";
  int unsigned far_atomics = 0;
  fab_req_t far_open[MaxSockets][NumHomeSlices][$];  // delivered, not yet answered
  bit far_direct[MaxSockets][NumHomeSlices][int];  // placed at the home by a test, by key
  int unsigned far_during_stop = 0;  // atomics accepted while a stop was open
  tb_nonposted late_read[MaxSockets][NumRootPorts][int];  // in the fabric at a reset, by fabric tag

  // ERROR COMPLETIONS OWED BY THE FABRIC
  typedef struct {
    longint   due;
    longint   earliest;  // the cycle after the drop
    longint   latest;    // completion timeout after the request entered the fabric
    fab_rsp_t rsp;
  } tb_owed_t;
  tb_owed_t owed[$];
  int unsigned owed_sent = 0;
  int unsigned owed_in_stop = 0;  // answered while its port's stop waited, before the stop limit

  // release tracking for the latency measurement
  bit ready_seen_low[MaxSockets][NumClusters];
  longint ready_rise[MaxSockets][NumClusters];
  longint rmw_busy_cycles = 0;

  // PORT AND LINK EVENTS FOR DIRECTED TESTS
  // Cycles count as the cycle in which the copy sees an input or shows an
  // output, so an offer and a stop of one cycle carry the same number.
  longint lock_offered[MaxSockets][NumClusters];  // first offer of the last locked request taken
  longint lock_taken[MaxSockets][NumClusters];
  longint init_left[MaxSockets][MaxSockets];  // last Init, by sender, then peer
  longint stop_rose[MaxSockets];  // last rise of the home-slice stops
  bit stop_before[MaxSockets];
  bit keep_rx[MaxSockets];  // log the lock messages delivered to the socket
  link_flit_t rx_log[MaxSockets][$];
  longint rx_log_cycle[MaxSockets][$];

  // faults injected by directed tests
  bit fc_req_hold[MaxSockets][NumClusters];  // fabric holds the request channel
  bit line_stalled[line_addr_t];  // home never completes accesses to the line

  function new(int unsigned num_sockets, int unsigned master, int unsigned seed, string test_name,
               bit grouped = 1'b0);
    cfg = new(num_sockets, master, test_name);
    if (grouped) cfg.set_groups();
    mem   = new(this);
    model = new(this);
    fcov  = new(this);
    for (int s = 0; s < MaxSockets; s++) begin
      in_reset[s] = 1'b1;
      reset_release[s] = 0;
      for (int c = 0; c < NumClusters; c++) begin
        clusters[s][c] = new(this, s, c);
        fc_snp_q[s][c] = new();
        fc_rsp_q[s][c] = new();
        fc_din_q[s][c] = new();
        expect_fc_req[s][c] = new();
        expect_fc_wb[s][c] = new();
        expect_fc_snprsp[s][c] = new();
        expect_fc_dout[s][c] = new();
        expect_cl_snp[s][c] = new();
        expect_cl_rsp[s][c] = new();
        expect_cl_din[s][c] = new();
        ready_seen_low[s][c] = 1'b0;
        ready_rise[s][c] = 0;
        fc_req_hold[s][c] = 1'b0;
        lock_offered[s][c] = -1;
        lock_taken[s][c] = -1;
      end
      for (int r = 0; r < NumRootPorts; r++) begin
        devices[s][r]  = new(this, s, r);
        fr_rsp_q[s][r] = new();
        fr_din_q[s][r] = new();
        fr_tgt_q[s][r] = new();
      end
      for (int h = 0; h < NumHomeSlices; h++) begin
        homes[s][h] = new(this, s, h);
        far_req_q[s][h] = new();
      end
      rmw_rsp_q[s] = new();
      rmw_din_q[s] = new();
      for (int d = 0; d < MaxSockets; d++) begin
        links[s][d] = new(cfg, s, d);
        init_left[s][d] = -1;
      end
      stop_rose[s] = -1;
      stop_before[s] = 1'b0;
      keep_rx[s] = 1'b0;
    end
  endfunction

  // TRAFFIC OPEN AT EACH StopReq
  int unsigned open_reads_at_stop = 0;
  int unsigned open_writebacks_at_stop = 0;
  int unsigned open_snoops_at_stop = 0;
  int unsigned open_io_at_stop = 0;

  function void count_open_traffic();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++) begin
        foreach (clusters[s][c].outstanding[t])
        if (clusters[s][c].outstanding[t].accepted &&
              clusters[s][c].outstanding[t].kind != TxnLocked)
          open_reads_at_stop++;
        open_writebacks_at_stop += clusters[s][c].wb_flight.num() + clusters[s][c].wb_q.size();
      end
      for (int h = 0; h < NumHomeSlices; h++) open_snoops_at_stop += homes[s][h].snoop_owner.num();
      for (int r = 0; r < NumRootPorts; r++)
      open_io_at_stop += devices[s][r].targets.size() + devices[s][r].dma_tag.num();
    end
  endfunction

  // REPORTING
  function void error(string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, message);
    if (errors == 200) begin
      $display("[%0d] too many errors, ending the test", cycle);
      finished = 1'b1;
    end
  endfunction

  function bit gap();
    return $urandom_range(99) < cfg.valid_gap_pct;
  endfunction

  function bit ready_draw();
    return $urandom_range(99) < cfg.ready_pct;
  endfunction

  function tb_device device_of(paddr_t addr);
    return devices[tb_socket_of(addr)][tb_root_port_of(addr)];
  endfunction

  // FABRIC ROUTING
  function int unsigned crossing(int unsigned from, int unsigned to);
    int unsigned latency;
    latency = $urandom_range(cfg.fabric_latency_max, cfg.fabric_latency_min);
    if (from != to && cfg.remote_adds_link) latency += links[from][to].latency();
    return latency;
  endfunction

  function void route_request(int unsigned socket, fab_req_t req);
    int unsigned target;
    target = tb_socket_of(req.addr);
    if (target >= cfg.num_sockets) begin
      error($sformatf("request to socket %0d, which does not exist", target));
      return;
    end
    if (req.op == OpLocked) begin
      error($sformatf(
            "locked request of node %0d.%0d reached the fabric", req.src.socket, req.src.agent));
      return;
    end
    if (tb_region(req.addr) == RegionMmio)
      fr_tgt_q[target][tb_root_port_of(req.addr)].push(req, cycle + crossing(socket, target));
    else homes[target][tb_slice_of(req.addr)].in_q.push(req, cycle + crossing(socket, target));
  endfunction

  function void send_rsp(int unsigned socket, fab_rsp_t rsp, int unsigned extra);
    int unsigned target;
    longint when;
    target = int'(rsp.dst.socket);
    when   = cycle + extra + crossing(socket, target);
    if (rsp.dst.agent < NumClusters) fc_rsp_q[target][rsp.dst.agent].push(rsp, when);
    else if (rsp.dst.agent < AgentHomeBase)
      fr_rsp_q[target][rsp.dst.agent-AgentRootPortBase].push(rsp, when);
    else if (rsp.dst.agent == AgentRmw) rmw_rsp_q[target].push(rsp, when);
    else
      error($sformatf("response for node %0d.%0d, which issues no requests", target, rsp.dst.agent
            ));
  endfunction

  function void send_data(int unsigned socket, fab_data_t data, int unsigned extra);
    int unsigned target;
    longint when;
    target = int'(data.dst.socket);
    when   = cycle + extra + crossing(socket, target);
    if (data.dst.agent < NumClusters) fc_din_q[target][data.dst.agent].push(data, when);
    else if (data.dst.agent < AgentHomeBase)
      fr_din_q[target][data.dst.agent-AgentRootPortBase].push(data, when);
    else if (data.dst.agent == AgentRmw) rmw_din_q[target].push(data, when);
    else
      error($sformatf("read data for node %0d.%0d, which issues no requests", target, data.dst.agent
            ));
  endfunction

  function void send_snoop(int unsigned socket, node_t target, fab_snp_t snp);
    fc_snp_q[target.socket][target.agent].push(snp, cycle + crossing(socket, target.socket));
  endfunction

  function void route_answer(int unsigned socket, tb_snoop_answer_t item);
    node_t dst;
    dst = item.has_data ? item.data.dst : item.rsp.dst;
    if (dst.agent < AgentHomeBase || dst.agent >= AgentRmw || dst.socket >= cfg.num_sockets) begin
      error($sformatf("snoop answer for node %0d.%0d, which is not a home", dst.socket, dst.agent));
      return;
    end
    homes[dst.socket][dst.agent-AgentHomeBase].answer_q.push(item, cycle + crossing(
                                                             socket, dst.socket));
  endfunction

  function void far_deliver(int unsigned socket, int unsigned slice, fab_req_t req);
    far_atomics++;
    far_req_q[socket][slice].push(req, cycle + 1);
  endfunction

  // An atomic that a test places at the home directly. Its result goes nowhere.
  function void far_inject(int unsigned socket, int unsigned slice, fab_req_t req, longint when);
    far_atomics++;
    far_direct[socket][slice][tb_far_ref::key_of(req.src, req.tag)] = 1'b1;
    far_req_q[socket][slice].push(req, when);
  endfunction

  function void configure_far(bit enable);
    cfg.far_enable = enable;
    for (int s = 0; s < MaxSockets; s++)
    for (int h = 0; h < NumHomeSlices; h++) homes[s][h].far_model.far_enable = enable;
  endfunction

  // PASS-THROUGH MATCHING
  // Requests entering the fabric while the executor holds the lock. A DMA
  // write pushed by a completion may still enter after the StopAck, because
  // the completion's requester can be on a socket that is still draining.
  function void check_hold(int unsigned socket, string channel, bit pushed = 1'b0);
    if (model.hold_open)
      error($sformatf("%s of socket %0d entered the fabric during the hold", channel, socket));
    if (model.socket_drained[socket] && !pushed &&
        !(channel == "DMA request" && model.socket_flushing[socket]))
      error($sformatf("%s of socket %0d entered the fabric after its StopAck", channel, socket));
  endfunction

  function void check_socket_stopped(int unsigned socket);
    for (int h = 0; h < NumHomeSlices; h++)
    if (!vif[socket].hs_stop[h] || !vif[socket].hs_stop_ack[h])
      error($sformatf("StopAck of socket %0d while home slice %0d is not stopped", socket, h));
    for (int c = 0; c < NumClusters; c++)
    // A locked request held open to the intake is not waited on by the stop.
    if (vif[socket].cl_wb_ready[c] || (vif[socket].cl_req_ready[c] &&
        !(vif[socket].cl_req_valid[c] && vif[socket].cl_req_flit[c].op == OpLocked)))
      error($sformatf("StopAck of socket %0d while cluster port %0d is open", socket, c));
  endfunction

  // INPUT TRANSFERS OF THE LAST EDGE
  function void take_inputs(int unsigned s);
    virtual tb_socket_if v;
    v = vif[s];
    for (int c = 0; c < NumClusters; c++) begin
      tb_cluster cl;
      cl = clusters[s][c];
      if (v.cl_req_fire_q[c]) begin
        v.cl_req_valid[c] = 1'b0;
        model.check_accept(s, req_offer_cycle[s][c]);
        if (cl.req_q[0].op == OpLocked) begin
          fcov.lock_accepted(s, c, cl.req_q[0]);
          lock_offered[s][c] = req_offer_cycle[s][c];
          lock_taken[s][c]   = cycle - 1;
        end
        if (cl.req_q[0].op != OpLocked) expect_fc_req[s][c].push(cl.req_q[0]);
        cl.on_req_fire();
      end
      if (v.cl_wb_fire_q[c]) begin
        v.cl_wb_valid[c] = 1'b0;
        expect_fc_wb[s][c].push(cl.wb_q[0].req);
        cl.on_wb_fire();
      end
      if (v.cl_snprsp_fire_q[c]) begin
        v.cl_snprsp_valid[c] = 1'b0;
        expect_fc_snprsp[s][c].push(cl.snprsp_q[0]);
        cl.on_snprsp_fire();
      end
      if (v.cl_dout_fire_q[c]) begin
        v.cl_dout_valid[c] = 1'b0;
        expect_fc_dout[s][c].push(cl.dout_q[0]);
        cl.on_dout_fire();
      end
      if (v.fc_snp_fire_q[c]) begin
        v.fc_snp_valid[c] = 1'b0;
        expect_cl_snp[s][c].push(fc_snp_q[s][c].front());
        fc_snp_q[s][c].pop();
      end
      if (v.fc_rsp_fire_q[c]) begin
        v.fc_rsp_valid[c] = 1'b0;
        expect_cl_rsp[s][c].push(fc_rsp_q[s][c].front());
        fc_rsp_q[s][c].pop();
      end
      if (v.fc_din_fire_q[c]) begin
        v.fc_din_valid[c] = 1'b0;
        expect_cl_din[s][c].push(fc_din_q[s][c].front());
        fc_din_q[s][c].pop();
      end
    end
    for (int r = 0; r < NumRootPorts; r++) begin
      tb_device dev;
      dev = devices[s][r];
      if (v.rp_in_p_fire_q[r]) begin
        v.rp_in_p_valid[r] = 1'b0;
        dev.on_in_p_fire();
      end
      if (v.rp_in_np_fire_q[r]) begin
        v.rp_in_np_valid[r] = 1'b0;
        dev.on_in_np_fire();
      end
      if (v.rp_in_cpl_fire_q[r]) begin
        v.rp_in_cpl_valid[r] = 1'b0;
        dev.on_in_cpl_fire();
      end
      if (v.fr_rsp_fire_q[r]) begin
        v.fr_rsp_valid[r] = 1'b0;
        dev.on_fabric_rsp(fr_rsp_q[s][r].front());
        fr_rsp_q[s][r].pop();
      end
      if (v.fr_din_fire_q[r]) begin
        int tag;
        v.fr_din_valid[r] = 1'b0;
        tag = int'(fr_din_q[s][r].front().tag);
        if (late_read[s][r].exists(tag)) late_read[s][r].delete(tag);
        else dev.on_fabric_data(fr_din_q[s][r].front());
        fr_din_q[s][r].pop();
      end
      if (v.fr_tgt_fire_q[r]) begin
        v.fr_tgt_valid[r] = 1'b0;
        dev.on_target(fr_tgt_q[s][r].front());
        fr_tgt_q[s][r].pop();
      end
    end
    for (int h = 0; h < NumHomeSlices; h++) begin
      if (v.hs_far_req_fire_q[h]) begin
        v.hs_far_req_valid[h] = 1'b0;
        far_open[s][h].push_back(far_req_q[s][h].front());
        homes[s][h].far_accept(far_req_q[s][h].front(), cycle - 1);
        fcov.far_accepted(s, h, far_req_q[s][h].front());
        if (model.open_epoch >= 0) far_during_stop++;
        far_req_q[s][h].pop();
      end
      if (v.hs_far_rdata_fire_q[h]) begin
        v.hs_far_rdata_valid[h] = 1'b0;
        homes[s][h].far_rdata_taken(drive_hs_far_rdata[s][h]);
      end
    end
    if (v.rmw_rsp_fire_q[0]) begin
      v.rmw_rsp_valid[0] = 1'b0;
      model.rmw_completion(s, rmw_rsp_q[s].front().tag);
      rmw_rsp_q[s].pop();
    end
    if (v.rmw_din_fire_q[0]) begin
      v.rmw_din_valid[0] = 1'b0;
      model.rmw_completion(s, rmw_din_q[s].front().tag);
      rmw_din_q[s].pop();
    end
  endfunction

  // A root port must not reuse a fabric tag while a request with it is still in
  // the fabric, and that includes a read it forwarded before its own reset.
  function void check_dma_tag(int unsigned s, int unsigned r, int tag);
    tb_device dev;
    bit busy;
    dev  = devices[s][r];
    busy = late_read[s][r].exists(tag);
    foreach (dev.posted[i])
    if (dev.posted[i].forwarded && !dev.posted[i].completed && dev.posted[i].fabric_tag == tag)
      busy = 1'b1;
    foreach (dev.nonposted[i])
    if (dev.nonposted[i].forwarded && !dev.nonposted[i].data_seen &&
          dev.nonposted[i].fabric_tag == tag)
      busy = 1'b1;
    if (busy)
      error($sformatf(
            "root port %0d.%0d: DMA request with fabric tag %0d, which is still in the fabric (%0d cycles after the last reset)",
            s,
            r,
            tag,
            cycle - reset_release[s]
            ));
  endfunction

  // OUTPUT TRANSFERS OF THE LAST EDGE
  function void take_outputs(int unsigned s);
    virtual tb_socket_if v;
    v = vif[s];
    for (int c = 0; c < NumClusters; c++) begin
      tb_cluster cl;
      cl = clusters[s][c];
      if (v.cl_snp_fire_q[c]) begin
        if (!expect_cl_snp[s][c].take(v.cl_snp_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: snoop not sent by a home or altered", s, c));
        cl.on_snp(v.cl_snp_flit_q[c]);
      end
      if (v.cl_rsp_fire_q[c]) begin
        fab_rsp_t rsp;
        rsp = v.cl_rsp_flit_q[c];
        if (!expect_cl_rsp[s][c].take(rsp)) begin
          bit merged;
          merged = cl.outstanding.exists(int'(rsp.tag)) &&
              cl.outstanding[int'(rsp.tag)].kind == TxnLocked;
          if (!merged)
            error($sformatf(
                  "cluster port %0d.%0d: response tag %0d not sent by the fabric or altered",
                  s,
                  c,
                  rsp.tag
                  ));
        end
        fcov.cluster_response(s, c, rsp);
        cl.on_rsp(rsp);
      end
      if (v.cl_din_fire_q[c]) begin
        if (!expect_cl_din[s][c].take(v.cl_din_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: read data not sent by the fabric or altered", s, c
                ));
        if (v.cl_din_flit_q[c].src.agent >= AgentHomeBase &&
            v.cl_din_flit_q[c].src.agent < AgentRmw)
          void'(homes[v.cl_din_flit_q[c].src.socket][v.cl_din_flit_q[c].src.agent-AgentHomeBase]
                    .fill_delivered(
              v.cl_din_flit_q[c].dst, v.cl_din_flit_q[c].tag
          ));
        cl.on_din(v.cl_din_flit_q[c]);
      end
      if (v.fc_req_fire_q[c]) begin
        check_hold(s, "cluster request");
        if (!expect_fc_req[s][c].take(v.fc_req_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: request not made by the cluster or altered", s, c
                ));
        route_request(s, v.fc_req_flit_q[c]);
      end
      if (v.fc_wb_fire_q[c]) begin
        check_hold(s, "cluster writeback");
        if (!expect_fc_wb[s][c].take(v.fc_wb_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: writeback not made by the cluster or altered", s, c
                ));
        route_request(s, v.fc_wb_flit_q[c]);
      end
      if (v.fc_snprsp_fire_q[c]) begin
        tb_snoop_answer_t item;
        if (!expect_fc_snprsp[s][c].take(v.fc_snprsp_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: snoop response altered", s, c));
        item = '0;
        item.rsp = v.fc_snprsp_flit_q[c];
        route_answer(s, item);
      end
      if (v.fc_dout_fire_q[c]) begin
        tb_snoop_answer_t item;
        if (!expect_fc_dout[s][c].take(v.fc_dout_flit_q[c]))
          error($sformatf("cluster port %0d.%0d: snoop data altered", s, c));
        item = '0;
        item.has_data = 1'b1;
        item.data = v.fc_dout_flit_q[c];
        route_answer(s, item);
      end
    end
    for (int r = 0; r < NumRootPorts; r++) begin
      tb_device dev;
      dev = devices[s][r];
      if (v.fr_req_fire_q[r]) begin
        check_hold(s, "DMA request", v.fr_req_flit_q[r].op == OpWriteUnique && dev.push_pending());
        check_dma_tag(s, r, int'(v.fr_req_flit_q[r].tag));
        dev.on_fabric_request(v.fr_req_flit_q[r]);
        route_request(s, v.fr_req_flit_q[r]);
      end
      if (v.fr_tgt_rsp_fire_q[r]) begin
        dev.on_target_rsp(v.fr_tgt_rsp_flit_q[r]);
        send_rsp(s, v.fr_tgt_rsp_flit_q[r], 0);
      end
      if (v.fr_tgt_data_fire_q[r]) begin
        fab_data_t data;
        tb_target  target;
        data   = v.fr_tgt_data_flit_q[r];
        target = dev.find_target(data.dst, data.tag, OpReadNoSnoop);
        if (data.debt && is_rmw_node(
                data.dst
            ) && target != null && target.completion_accepted &&
                !model.expired_tag[data.dst.socket].exists(
                int'(data.tag)
            ))
          model.note_debt_order(s, r, target.cpl_seq);
        dev.on_target_data(v.fr_tgt_data_flit_q[r]);
        send_data(s, v.fr_tgt_data_flit_q[r], 0);
      end
      if (v.rp_out_p_fire_q[r]) dev.on_out_p(v.rp_out_p_flit_q[r]);
      if (v.rp_out_np_fire_q[r]) dev.on_out_np(v.rp_out_np_flit_q[r]);
      if (v.rp_out_cpl_fire_q[r]) dev.on_out_cpl(v.rp_out_cpl_flit_q[r]);
    end
    for (int h = 0; h < NumHomeSlices; h++) begin
      if (v.hs_far_rsp_fire_q[h]) begin
        bit known;
        int key;
        known = 1'b0;
        foreach (far_open[s][h][i])
        if (far_open[s][h][i].src == v.hs_far_rsp_flit_q[h].dst &&
              far_open[s][h][i].tag == v.hs_far_rsp_flit_q[h].tag) begin
          far_open[s][h].delete(i);
          known = 1'b1;
          break;
        end
        if (!known)
          error($sformatf(
                "home slice %0d.%0d: far-atomic result for %0d.%0d tag %0d with none open",
                s,
                h,
                v.hs_far_rsp_flit_q[h].dst.socket,
                v.hs_far_rsp_flit_q[h].dst.agent,
                v.hs_far_rsp_flit_q[h].tag
                ));
        homes[s][h].far_model.response(v.hs_far_rsp_flit_q[h]);
        fcov.far_response(s, h, v.hs_far_rsp_flit_q[h]);
        homes[s][h].far_rsp_pending = 1'b0;
        key = tb_far_ref::key_of(v.hs_far_rsp_flit_q[h].dst, v.hs_far_rsp_flit_q[h].tag);
        if (far_direct[s][h].exists(key)) far_direct[s][h].delete(key);
        else send_rsp(s, v.hs_far_rsp_flit_q[h], 0);
      end
      if (v.hs_far_rd_fire_q[h] && v.hs_far_wb_fire_q[h]) homes[s][h].far_both++;
      if (v.hs_far_wb_fire_q[h]) begin
        homes[s][h].far_wb_pending = 1'b0;
        fcov.far_write_back(s, h, v.hs_far_wb_flit_q[h]);
        if (!cfg.far_enable)
          error($sformatf("home slice %0d.%0d: far-atomic write-back without the engine", s, h));
        else homes[s][h].far_write_back(v.hs_far_wb_flit_q[h]);
      end
      if (v.hs_far_rd_fire_q[h]) begin
        if (!cfg.far_enable)
          error($sformatf("home slice %0d.%0d: far-atomic line read without the engine", s, h));
        else homes[s][h].far_read(v.hs_far_rd_flit_q[h]);
      end
    end
    if (v.rmw_req_fire_q[0]) begin
      model.rmw_request(s, v.rmw_req_flit_q[0]);
      route_request(s, v.rmw_req_flit_q[0]);
    end
  endfunction

  // DRIVE THE NEXT CYCLE
  function void drive(int unsigned s);
    virtual tb_socket_if v;
    bit open;
    v = vif[s];
    open = !in_reset[s];
    for (int c = 0; c < NumClusters; c++) begin
      tb_cluster cl;
      cl = clusters[s][c];
      if (!v.cl_req_valid[c]) req_offer_cycle[s][c] = cycle;
      `TB_PRESENT_Q(v, cl_req, c, cl.req_q)
      if (!v.cl_wb_valid[c] && cl.wb_q.size() != 0 && !gap()) begin
        v.cl_wb_valid[c]  = 1'b1;
        drive_cl_wb[s][c] = cl.wb_q[0].req;
      end
      `TB_PRESENT_Q(v, cl_snprsp, c, cl.snprsp_q)
      `TB_PRESENT_Q(v, cl_dout, c, cl.dout_q)
      `TB_PRESENT_DQ(v, fc_snp, c, fc_snp_q[s][c])
      `TB_PRESENT_DQ(v, fc_rsp, c, fc_rsp_q[s][c])
      `TB_PRESENT_DQ(v, fc_din, c, fc_din_q[s][c])
      v.cl_snp_ready[c] = open && ready_draw();
      v.cl_rsp_ready[c] = open && ready_draw();
      v.cl_din_ready[c] = open && ready_draw();
      v.fc_req_ready[c] = open && ready_draw() && !fc_req_hold[s][c];
      v.fc_wb_ready[c] = open && ready_draw();
      v.fc_snprsp_ready[c] = open && ready_draw();
      v.fc_dout_ready[c] = open && ready_draw();
    end
    for (int r = 0; r < NumRootPorts; r++) begin
      tb_device dev;
      dev = devices[s][r];
      // An older posted write stays presented while another class shows a later stamp.
      if (!v.rp_in_p_valid[r] && dev.p_q.size() != 0 &&
          (!gap() || dev.np_q.size() != 0 || dev.cpl_q.size() != 0)) begin
        v.rp_in_p_valid[r]  = 1'b1;
        drive_rp_in_p[s][r] = dev.p_q[0];
      end
      `TB_PRESENT_Q(v, rp_in_np, r, dev.np_q)
      if (!v.rp_in_cpl_valid[r] && dev.cpl_presentable() && !gap()) begin
        v.rp_in_cpl_valid[r]  = 1'b1;
        drive_rp_in_cpl[s][r] = dev.cpl_q[0];
      end
      `TB_PRESENT_DQ(v, fr_rsp, r, fr_rsp_q[s][r])
      `TB_PRESENT_DQ(v, fr_din, r, fr_din_q[s][r])
      `TB_PRESENT_DQ(v, fr_tgt, r, fr_tgt_q[s][r])
      v.rp_out_p_ready[r] = open && ready_draw() && dev.post_ready();
      v.rp_out_np_ready[r] = open && ready_draw();
      v.rp_out_cpl_ready[r] = open && ready_draw();
      v.fr_req_ready[r] = open && ready_draw();
      v.fr_tgt_rsp_ready[r] = open && ready_draw();
      v.fr_tgt_data_ready[r] = open && ready_draw();
    end
    for (int h = 0; h < NumHomeSlices; h++) begin
      `TB_PRESENT_DQ(v, hs_far_req, h, far_req_q[s][h])
      if (open) begin
        far_rdata_t rdata;
        line_addr_t line;
        homes[s][h].far_rsp_pending &= v.hs_far_rsp_valid[h];
        homes[s][h].far_wb_pending &= v.hs_far_wb_valid[h];
        homes[s][h].far_watch(v.hs_far_rsp_valid[h], v.hs_far_rsp_flit[h], v.hs_far_wb_valid[h],
                              v.hs_far_wb_flit[h]);
        if (!v.hs_far_rdata_valid[h] && homes[s][h].far_rdata_next(rdata, gap())) begin
          v.hs_far_rdata_valid[h]  = 1'b1;
          drive_hs_far_rdata[s][h] = rdata;
        end
        v.hs_line_wanted_valid[h] = homes[s][h].far_wanted_next(line);
        v.hs_line_wanted[h] = line;
      end else begin
        v.hs_line_wanted_valid[h] = 1'b0;
      end
      v.hs_far_rsp_ready[h] = open && ready_draw();
      v.hs_far_rd_ready[h] = open && ready_draw();
      v.hs_far_wb_ready[h] = open && ready_draw();
      v.hs_stop_ack[h] = homes[s][h].stop_ack;
    end
    `TB_PRESENT_DQ(v, rmw_rsp, 0, rmw_rsp_q[s])
    `TB_PRESENT_DQ(v, rmw_din, 0, rmw_din_q[s])
    v.rmw_req_ready[0] = open && ready_draw();
  endfunction

  function void drive_idle(int unsigned s);
    virtual tb_socket_if v;
    v = vif[s];
    v.rst_n = 1'b0;
    v.cl_req_valid = '0;
    v.cl_wb_valid = '0;
    v.cl_snprsp_valid = '0;
    v.cl_dout_valid = '0;
    v.fc_snp_valid = '0;
    v.fc_rsp_valid = '0;
    v.fc_din_valid = '0;
    v.rp_in_p_valid = '0;
    v.rp_in_np_valid = '0;
    v.rp_in_cpl_valid = '0;
    v.fr_rsp_valid = '0;
    v.fr_din_valid = '0;
    v.fr_tgt_valid = '0;
    v.hs_far_req_valid = '0;
    v.hs_far_rdata_valid = '0;
    v.rmw_rsp_valid = '0;
    v.rmw_din_valid = '0;
    drive_cl_req[s] = '0;
    drive_cl_wb[s] = '0;
    drive_cl_snprsp[s] = '0;
    drive_cl_dout[s] = '0;
    drive_fc_snp[s] = '0;
    drive_fc_rsp[s] = '0;
    drive_fc_din[s] = '0;
    drive_rp_in_p[s] = '0;
    drive_rp_in_np[s] = '0;
    drive_rp_in_cpl[s] = '0;
    drive_fr_rsp[s] = '0;
    drive_fr_din[s] = '0;
    drive_fr_tgt[s] = '0;
    drive_hs_far_req[s] = '0;
    drive_hs_far_rdata[s] = '0;
    drive_rmw_rsp[s] = '0;
    drive_rmw_din[s] = '0;
    v.cl_snp_ready = '0;
    v.cl_rsp_ready = '0;
    v.cl_din_ready = '0;
    v.fc_req_ready = '0;
    v.fc_wb_ready = '0;
    v.fc_snprsp_ready = '0;
    v.fc_dout_ready = '0;
    v.rp_out_p_ready = '0;
    v.rp_out_np_ready = '0;
    v.rp_out_cpl_ready = '0;
    v.fr_req_ready = '0;
    v.fr_tgt_rsp_ready = '0;
    v.fr_tgt_data_ready = '0;
    v.hs_far_rsp_ready = '0;
    v.hs_far_rd_ready = '0;
    v.hs_far_wb_ready = '0;
    v.rmw_req_ready = '0;
    v.hs_line_wanted_valid = '0;
    v.hs_line_wanted = '0;
    v.hs_stop_ack = '0;
    v.link_rx_valid = '0;
    drive_link_rx[s] = '0;
    v.psel = 1'b0;
    v.penable = 1'b0;
    v.pwrite = 1'b0;
    v.paddr = '0;
    v.pwdata = '0;
    v.pstrb = '0;
    v.pprot = '0;
  endfunction

  // LINKS
  // Link ports are indexed by peer socket up to four sockets, and by the
  // link_peer_i straps above.
  function void step_links();
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int d = 0; d < cfg.num_sockets; d++) begin
      int port;
      if (!cfg.linked(s, d)) continue;
      port = cfg.port_of(s, d);
      if (!in_reset[s] && vif[s].link_tx_valid_q[port]) begin
        model.on_tx(s, d, vif[s].link_tx_flit_q[port]);
        if (vif[s].link_tx_flit_q[port].msg_valid &&
            vif[s].link_tx_flit_q[port].msg.mtype == MsgInit)
          init_left[s][d] = cycle - 1;
        if (!cfg.neighbours(
                s, d
            ) && vif[s].link_tx_flit_q[port].msg_valid &&
                !(vif[s].link_tx_flit_q[port].msg.mtype inside {MsgInit, MsgInitAck}))
          error($sformatf(
                "socket %0d sent %s to socket %0d, which is not its neighbour in the groups",
                s,
                vif[s].link_tx_flit_q[port].msg.mtype.name(),
                d
                ));
        fcov.link_sent(s, d, vif[s].link_tx_flit_q[port]);
        links[s][d].send(vif[s].link_tx_flit_q[port], cycle);
      end
    end
    if (cfg.grouped) check_unused_ports();
    for (int d = 0; d < cfg.num_sockets; d++) vif[d].link_rx_valid = '0;
    for (int d = 0; d < cfg.num_sockets; d++)
    for (int s = 0; s < cfg.num_sockets; s++) begin
      link_flit_t flit;
      int port;
      if (!cfg.linked(s, d)) continue;
      port = cfg.port_of(d, s);
      if (links[s][d].deliver(cycle, flit)) begin
        vif[d].link_rx_valid[port] = 1'b1;
        drive_link_rx[d][port] = flit;
        if (!in_reset[d]) begin
          fcov.link_received(s, d, flit);
          model.on_rx(s, d, flit);
        end
        if (keep_rx[d] && flit.msg_valid) begin
          rx_log[d].push_back(flit);
          rx_log_cycle[d].push_back(cycle);
        end
      end
    end
  endfunction

  // A grouped copy must send nothing on a port that no link joins.
  function void check_unused_ports();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      bit used[MaxSockets];
      if (in_reset[s]) continue;
      foreach (used[p]) used[p] = 1'b0;
      for (int d = 0; d < cfg.num_sockets; d++)
      if (cfg.linked(s, d)) used[cfg.port_of(s, d)] = 1'b1;
      for (int p = 0; p < cfg.link_ports(); p++)
      if (!used[p] && vif[s].link_tx_valid_q[p])
        error($sformatf("socket %0d sent on link port %0d, which no link joins", s, p));
    end
  endfunction

  function void track_release();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (!in_reset[s] && vif[s].hs_stop != '0 && !stop_before[s]) stop_rose[s] = cycle;
      stop_before[s] = in_reset[s] || vif[s].hs_stop != '0;
    end
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int c = 0; c < NumClusters; c++) begin
      if (!vif[s].cl_req_ready[c]) ready_seen_low[s][c] = 1'b1;
      else if (ready_seen_low[s][c]) begin
        ready_seen_low[s][c] = 1'b0;
        ready_rise[s][c] = cycle;
      end
    end
  endfunction

  // CYCLE
  function void step();
    cycle++;
    if (cycle > cfg.max_cycles && !finished) begin
      error($sformatf("watchdog: test ran past %0d cycles", cfg.max_cycles));
      finished = 1'b1;
    end
    step_links();
    for (int s = 0; s < cfg.num_sockets; s++) if (!in_reset[s]) take_inputs(s);
    for (int s = 0; s < cfg.num_sockets; s++) if (!in_reset[s]) take_outputs(s);
    send_owed();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++) clusters[s][c].step();
      for (int r = 0; r < NumRootPorts; r++) devices[s][r].step();
      for (int h = 0; h < NumHomeSlices; h++) homes[s][h].step(vif[s].hs_stop[h] && !in_reset[s]);
    end
    model.step();
    fcov.sample();
    for (int s = 0; s < cfg.num_sockets; s++) drive(s);
    track_release();
  endfunction

  // TEST CONTROL
  task wait_cycles(int unsigned count);
    repeat (count) @(negedge vif[0].clk);
  endtask

  function void set_traffic(bit on);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++)
      clusters[s][c].traffic_on = on && c < cfg.active_clusters && cfg.active_sockets_mask[s];
      for (int r = 0; r < NumRootPorts; r++) devices[s][r].traffic_on = on;
    end
  endfunction

  function bit system_quiet();
    if (owed.size() != 0) return 1'b0;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++) begin
        if (!clusters[s][c].quiet()) return 1'b0;
        if (fc_snp_q[s][c].size() != 0 || fc_rsp_q[s][c].size() != 0 || fc_din_q[s][c].size() != 0)
          return 1'b0;
      end
      for (int r = 0; r < NumRootPorts; r++) begin
        if (!devices[s][r].quiet()) return 1'b0;
        if (fr_rsp_q[s][r].size() != 0 || fr_din_q[s][r].size() != 0 || fr_tgt_q[s][r].size() != 0)
          return 1'b0;
      end
      for (int h = 0; h < NumHomeSlices; h++)
      if (!homes[s][h].quiet() || far_req_q[s][h].size() != 0) return 1'b0;
      if (rmw_rsp_q[s].size() != 0 || rmw_din_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void describe_busy();
    if (owed.size() != 0)
      $display(
          "  fabric: %0d error completions owed, the first due in cycle %0d",
          owed.size(),
          owed[0].due
      );
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++) begin
        tb_cluster cl;
        cl = clusters[s][c];
        if (!cl.quiet()) begin
          $display(
              "  cluster %0d.%0d: %0d open, %0d writebacks waiting, %0d in flight, %0d requests waiting, %0d snoops",
              s, c, cl.outstanding.num(), cl.wb_q.size(), cl.wb_flight.num(), cl.req_q.size(),
              cl.snoop_q.size());
          foreach (cl.outstanding[t])
          $display(
              "    tag %0d %s line %h issued %0d accepted %0d",
              t,
              cl.outstanding[t].kind.name(),
              cl.outstanding[t].line,
              cl.outstanding[t].issue_cycle,
              cl.outstanding[t].accepted
          );
        end
      end
      for (int r = 0; r < NumRootPorts; r++)
      if (!devices[s][r].quiet())
        $display(
            "  root port %0d.%0d: %0d posted, %0d DMA reads, %0d MMIO, queues %0d/%0d/%0d",
            s,
            r,
            devices[s][r].posted.size(),
            devices[s][r].dma_tag.num(),
            devices[s][r].targets.size(),
            devices[s][r].p_q.size(),
            devices[s][r].np_q.size(),
            devices[s][r].cpl_q.size()
        );
      for (int h = 0; h < NumHomeSlices; h++)
      if (!homes[s][h].quiet()) begin
        $display("  home %0d.%0d: %0d arriving, %0d answers, %0d blocked, %0d open", s, h,
                 homes[s][h].in_q.size(), homes[s][h].answer_q.size(), homes[s][h].blocked.size(),
                 homes[s][h].txns.size());
        foreach (homes[s][h].txns[i])
        $display(
            "    line %h %s phase %s pending %0d wait_wb %0d back_inval %0d",
            homes[s][h].txns[i].line,
            homes[s][h].txns[i].req.op.name(),
            homes[s][h].txns[i].phase.name(),
            homes[s][h].txns[i].pending,
            homes[s][h].txns[i].wait_wb,
            homes[s][h].txns[i].back_invalidate
        );
      end
    end
  endfunction

  task wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!system_quiet() && waited < limit && !finished) begin
      wait_cycles(16);
      waited += 16;
    end
    if (!system_quiet()) begin
      describe_busy();
      error($sformatf("system not quiet %0d cycles after the traffic stopped", limit));
    end
  endtask

  task reset_all();
    for (int s = 0; s < cfg.num_sockets; s++) drive_idle(s);
    started = 1'b1;
    wait_cycles(10);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      vif[s].rst_n = 1'b1;
      in_reset[s]  = 1'b0;
    end
  endtask

  // Reset one socket alone for a few cycles while the others run
  task reset_socket(int unsigned s, int unsigned length);
    vif[s].rst_n = 1'b0;
    in_reset[s]  = 1'b1;
    model.socket_reset(s);
    reset_losses(s);
    wait_cycles(length);
    vif[s].rst_n = 1'b1;
    in_reset[s] = 1'b0;
    reset_release[s] = cycle;
  endtask

  // Work held inside the copy is lost with its reset
  function void reset_losses(int unsigned s);
    for (int c = 0; c < NumClusters; c++) begin
      tb_cluster cl;
      cl = clusters[s][c];

      // request in the port stage
      foreach (expect_fc_req[s][c].items[i])
      lose_request(expect_fc_req[s][c].items[i].src, expect_fc_req[s][c].items[i].tag);
      expect_fc_req[s][c].items.delete();

      foreach (cl.outstanding[t])
      if (cl.outstanding[t].kind == TxnLocked && cl.outstanding[t].accepted) begin
        cl.outstanding.delete(t);
        cl.lock_outstanding = 1'b0;
        cl.locks_done++;
      end
    end
    for (int r = 0; r < NumRootPorts; r++) begin
      tb_device dev;
      dev = devices[s][r];
      // The executor gives up its own accesses at the access timeout.
      foreach (dev.targets[i]) begin
        node_t src;
        src = dev.targets[i].req.src;
        if (src.agent < NumClusters) owe_error(s, r, dev.targets[i].req);
        else if (!is_rmw_node(src))
          error($sformatf(
                "root port %0d.%0d: reset dropped a request of node %0d.%0d, which has no model",
                s,
                r,
                src.socket,
                src.agent
                ));
      end
      dev.targets.delete();
      for (int i = 0; i < dev.posted.size(); i++)
      if (dev.posted[i].accepted && !dev.posted[i].forwarded) begin
        dev.posted.delete(i);
        i--;
      end
      // The data of a DMA read already in the fabric returns after the reset and is
      // dropped by the copy. Its fabric tag is kept until then, to match that data
      // and to catch a later read that reuses the tag too early.
      for (int i = 0; i < dev.nonposted.size(); i++)
      if (dev.nonposted[i].accepted && !dev.nonposted[i].delivered) begin
        dev.dma_tag.delete(int'(dev.nonposted[i].tlp.tag));
        if (dev.nonposted[i].forwarded && !dev.nonposted[i].data_seen)
          late_read[s][r][dev.nonposted[i].fabric_tag] = dev.nonposted[i];
        dev.nonposted.delete(i);
        i--;
      end
    end
    // The home answers far atomics the engine had not finished, and poisons and
    // releases the lines it held for the engine.
    for (int h = 0; h < NumHomeSlices; h++) begin
      foreach (far_open[s][h][i]) begin
        fab_rsp_t rsp;
        int key;
        rsp = '0;
        rsp.dst = far_open[s][h][i].src;
        rsp.src = node_of(socket_t'(s), AgentHomeBase + h);
        rsp.tag = far_open[s][h][i].tag;
        rsp.status = RspFaultPoison;
        key = tb_far_ref::key_of(rsp.dst, rsp.tag);
        if (far_direct[s][h].exists(key)) far_direct[s][h].delete(key);
        else send_rsp(s, rsp, 1);
      end
      far_open[s][h].delete();
      homes[s][h].far_reset();
      vif[s].hs_far_rdata_valid[h] = 1'b0;
    end
  endfunction

  // A request that a reset copy took on fr_tgt and never completed. The fabric
  // answers it with RspError once it has been in the fabric for the completion
  // timeout.
  function void owe_error(int unsigned s, int unsigned r, fab_req_t req);
    tb_cluster cl;
    tb_owed_t  item;
    cl = clusters[req.src.socket][req.src.agent];
    if (!cl.outstanding.exists(int'(req.tag))) begin
      error($sformatf(
            "root port %0d.%0d: MMIO request of %0d.%0d tag %0d taken at a reset but not open at its cluster",
            s,
            r,
            req.src.socket,
            req.src.agent,
            req.tag
            ));
      return;
    end
    cl.outstanding[int'(req.tag)].fabric_error = 1'b1;
    item.earliest = cycle + 1;
    item.latest = cl.outstanding[int'(req.tag)].accept_cycle + cfg.completion_timeout;
    item.due = item.latest;
    if (cfg.owed_random && item.latest > item.earliest)
      item.due = longint'($urandom_range(int'(item.latest - item.earliest))) + item.earliest;
    item.rsp = '0;
    item.rsp.dst = req.src;
    item.rsp.src = node_of(socket_t'(s), AgentRootPortBase + r);
    item.rsp.tag = req.tag;
    item.rsp.status = RspError;
    owed.push_back(item);
    $display(
        "[%0d] fabric: request of %0d.%0d tag %0d dropped at root port %0d.%0d, RspError due in cycle %0d of %0d to %0d",
        cycle, req.src.socket, req.src.agent, req.tag, s, r, item.due, item.earliest, item.latest);
  endfunction

  // A test moves an owed answer to a cycle of its choice. The cycle must lie
  // inside the window that the fabric is allowed.
  function bit aim_owed(node_t dst, tag_t tag, longint due);
    foreach (owed[i])
    if (owed[i].rsp.dst == dst && owed[i].rsp.tag == tag) begin
      if (due < owed[i].earliest || due > owed[i].latest || due <= cycle) begin
        error($sformatf(
              "fabric: answer to %0d.%0d tag %0d aimed at cycle %0d, outside %0d to %0d",
              dst.socket,
              dst.agent,
              tag,
              due,
              owed[i].earliest > cycle ? owed[i].earliest : cycle + 1,
              owed[i].latest
              ));
        return 1'b0;
      end
      owed[i].due = due;
      $display("[%0d] fabric: answer to %0d.%0d tag %0d moved to cycle %0d", cycle, dst.socket,
               dst.agent, tag, due);
      return 1'b1;
    end
    error($sformatf("fabric: no answer owed to %0d.%0d tag %0d", dst.socket, dst.agent, tag));
    return 1'b0;
  endfunction

  // A socket that has taken the StopReq of the epoch and not yet sent its
  // StopAck. The master's own StopReq and StopAck stay in its loopback, so there
  // only the open epoch is known. The relay's own socket is never known to be
  // stopping, because its stop may start as late as its drain ends.
  function bit stopping_in(int unsigned s, int epoch);
    if (epoch < 0 || !model.stop_time.exists(epoch) || !model.socket_stopped[s]) return 1'b0;
    if (s == cfg.master) return model.open_epoch == epoch;
    if (model.stop_start_unbounded[s]) return 1'b0;
    return model.socket_stop_epoch[s] == epoch && !model.socket_drained[s];
  endfunction

  // The answer reaches a port whose socket is stopping in the open epoch, before
  // the stop limit.
  function bit owed_lands_in_stop(node_t dst);
    int epoch;
    epoch = model.open_epoch;
    return stopping_in(
        dst.socket, epoch
    ) && !model.aborted.exists(
        epoch
    ) && cycle < model.stop_time[epoch] + cfg.stop_timeout;
  endfunction

  // The timer runs beside the requester, so the answer is presented at its
  // cluster port when the timeout expires and takes no fabric crossing.
  function void send_owed();
    for (int i = 0; i < owed.size(); i++)
    if (owed[i].due <= cycle) begin
      fc_rsp_q[owed[i].rsp.dst.socket][owed[i].rsp.dst.agent].push(owed[i].rsp, cycle);
      owed_sent++;
      if (owed_lands_in_stop(owed[i].rsp.dst)) begin
        owed_in_stop++;
        fcov.hit("corner.fabric_error_in_stop");
      end
      owed.delete(i);
      i--;
    end
  endfunction

  function void lose_request(node_t src, tag_t tag);
    if (src.agent < NumClusters) begin
      tb_cluster cl;
      cl = clusters[src.socket][src.agent];
      if (cl.outstanding.exists(int'(tag))) begin
        cl.busy_line.delete(cl.outstanding[int'(tag)].line);
        cl.outstanding.delete(int'(tag));
      end
    end
  endfunction

  // END OF TEST
  function void final_check();
    model.final_check();
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int r = 0; r < NumRootPorts; r++)
    if (late_read[s][r].num() != 0)
      error($sformatf(
            "root port %0d.%0d: data of %0d DMA reads from before the reset never returned",
            s,
            r,
            late_read[s][r].num()
            ));
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int h = 0; h < NumHomeSlices; h++) homes[s][h].far_final();
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int c = 0; c < NumClusters; c++) begin
      if (expect_fc_req[s][c].size() != 0)
        error($sformatf(
              "cluster port %0d.%0d: %0d requests never reached the fabric",
              s,
              c,
              expect_fc_req[s][c].size()
              ));
      if (expect_fc_wb[s][c].size() != 0)
        error($sformatf("cluster port %0d.%0d: writebacks never reached the fabric", s, c));
      if (expect_cl_rsp[s][c].size() != 0 || expect_cl_din[s][c].size() != 0)
        error($sformatf("cluster port %0d.%0d: completions never reached the cluster", s, c));
      if (expect_cl_snp[s][c].size() != 0)
        error($sformatf("cluster port %0d.%0d: snoops never reached the cluster", s, c));
    end
    foreach (mem.actual[line]) begin
      bit owned;
      if (mem.poisoned.exists(line)) continue;
      owned = 1'b0;
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int c = 0; c < NumClusters; c++)
      if (clusters[s][c].cache_owned.exists(line) && clusters[s][c].cache_owned[line]) owned = 1'b1;
      if (!owned && mem.actual[line] != mem.coherent_value(line))
        error($sformatf("line %h differs from the reference at the end", line));
    end
  endfunction

  function void report();
    int unsigned requests;
    int unsigned snoops;
    int unsigned back_invalidations;
    int unsigned discarded;
    int unsigned dma;
    int unsigned mmio;
    requests = 0;
    snoops = 0;
    back_invalidations = 0;
    discarded = 0;
    dma = 0;
    mmio = 0;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int c = 0; c < NumClusters; c++) requests += clusters[s][c].issued;
      for (int h = 0; h < NumHomeSlices; h++) begin
        snoops += homes[s][h].snoops_sent;
        back_invalidations += homes[s][h].back_invalidations;
        discarded += homes[s][h].discarded;
      end
      for (int r = 0; r < NumRootPorts; r++) begin
        dma += devices[s][r].dma_writes + devices[s][r].dma_reads;
        mmio += devices[s][r].mmio_reads + devices[s][r].mmio_writes;
      end
    end
    $display(
        "[%0d] traffic: %0d snoops, %0d back-invalidations, %0d stale writebacks discarded, %0d DMA, %0d MMIO",
        cycle, snoops, back_invalidations, discarded, dma, mmio);
    $display(
        "[%0d] summary: %0d cluster requests, %0d tenures, %0d locks ok, %0d locks faulted, %0d replays, %0d far atomics",
        cycle, requests, model.tenures, model.locks_ok, model.locks_faulted, model.replays,
        far_atomics);
    if (owed_sent != 0)
      $display(
          "[%0d] fabric: %0d requests dropped by a reset answered RspError, %0d of them during a stop",
          cycle,
          owed_sent,
          owed_in_stop
      );
    fcov.report();
    if (errors == 0) $display("TEST PASSED %s", cfg.test_name);
    else $display("TEST FAILED %s: %0d errors, first: %s", cfg.test_name, errors, first_error);
  endfunction
endclass
