// Locked-request intake with classification, tenant policy and the per-cluster lock table.
module pls_intake
  import pls_pkg::*;
  import pls_intake_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,
    input tenant_policy_t [NumTenants-1:0] policy,

    pls_chan_if.rx lock_req[NumClusters],  // fab_req_t from each cluster shim
    pls_chan_if.tx lock_rsp[NumClusters],  // fab_rsp_t to each cluster shim

    pls_chan_if.tx         msg_tx,    // msg_tx_t, LockReq
    pls_msg_rx_if.consumer msg_rx,    // Deny, StopReq, Grant, Abort, Init
    pls_linkstat_if.mon    linkstat,
    pls_exec_if.intake     exec,
    pls_event_if.intake    events
);

  // TYPES
  typedef enum logic [2:0] {
    EntFree     = 3'd0,
    EntClassify = 3'd1,  // accepted, in the classify stage
    EntSend     = 3'd2,  // LockReq queued for the messenger
    EntWait     = 3'd3,  // LockReq sent
    EntSelected = 3'd4,  // named holder by StopReq
    EntGranted  = 3'd5,  // granted, not yet offered to the executor
    EntExec     = 3'd6,  // offered to or held by the executor
    EntRespond  = 3'd7   // response waiting for the shim
  } entry_state_e;

  localparam int unsigned FifoPtrW = ClusterW + 1;

  typedef logic [FifoPtrW-1:0] fifo_ptr_t;

  // FLAT CHANNEL VIEWS
  cluster_mask_t                   rsp_valid;
  cluster_mask_t                   rsp_ready;
  fab_rsp_t      [NumClusters-1:0] rsp_flit;

  for (genvar c = 0; c < NumClusters; c++) begin : g_port
    assign lock_rsp[c].valid = rsp_valid[c];
    assign lock_rsp[c].flit  = rsp_flit[c];
    assign rsp_ready[c]      = lock_rsp[c].ready;
  end

  // ENTRY TABLE
  entry_state_e  state_q    [NumClusters];
  epoch_t        epoch_q    [NumClusters];
  tenant_t       tenant_q   [NumClusters];
  lock_class_e   class_q    [NumClusters];
  node_t         src_q      [NumClusters];
  tag_t          tag_q      [NumClusters];
  rsp_status_e   status_q   [NumClusters];
  operand_t      result_q   [NumClusters];

  cluster_mask_t entry_busy;
  cluster_mask_t entry_exec;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      entry_busy[c] = state_q[c] != EntFree;
      entry_exec[c] = state_q[c] == EntExec;
    end
  end

  // FRONT END
  pls_intake_front_if front ();

  pls_intake_front u_front (
      .clk     (clk),
      .rst_n   (rst_n),
      .policy  (policy),
      .lock_req(lock_req),
      .front   (front)
  );

  assign front.entry_busy = entry_busy;

  // CLASSIFY STAGE
  // The _q signals are the front end's stage register
  cluster_mask_t accept;
  logic          s1_valid_q;
  cluster_t      s1_cluster_q;
  payload_t      s1_payload_q;
  lock_class_e   s1_class;
  logic          s1_proceed;
  rsp_status_e   s1_status;

  assign accept              = front.accept;
  assign s1_valid_q          = front.s1_valid;
  assign s1_cluster_q        = front.s1_cluster;
  assign s1_payload_q        = front.s1_payload;
  assign s1_class            = front.s1_class;
  assign s1_proceed          = front.s1_proceed;
  assign s1_status           = front.s1_status;

  // POLICY EVENTS
  assign events.count_valid  = front.count_valid;
  assign events.count_tenant = front.policy_tenant;
  assign events.trap_valid   = front.trap_valid;
  assign events.trap_tenant  = front.policy_tenant;

  // PAYLOAD RAM
  logic     ram_write_en;
  cluster_t ram_write_addr;
  logic     ram_read_en;
  cluster_t ram_read_addr;
  payload_t ram_read_data;

  assign ram_write_en   = s1_valid_q && s1_proceed;
  assign ram_write_addr = s1_cluster_q;

  pls_ram_1r1w #(
      .WIDTH(PayloadW),
      .DEPTH(NumClusters)
  ) u_payload (
      .clk       (clk),
      .write_en  (ram_write_en),
      .write_addr(ram_write_addr),
      .write_data(s1_payload_q),
      .read_en   (ram_read_en),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

  // LOCKREQ QUEUE
  // Holds the clusters whose LockReq is still to be sent, in acceptance order.
  // Every cluster appears at most once, so 16 places never overflow.
  cluster_t  send_fifo_q  [NumClusters];
  fifo_ptr_t send_head_q;
  fifo_ptr_t send_tail_q;
  logic      send_push;
  logic      send_pop;
  logic      send_load;
  logic      send_discard;
  logic      send_empty;
  cluster_t  send_cluster;

  assign send_push    = s1_valid_q && s1_proceed;
  assign send_empty   = send_head_q == send_tail_q;
  assign send_cluster = send_fifo_q[send_head_q[FifoPtrW-2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_head_q <= '0;
      send_tail_q <= '0;
    end else begin
      if (send_push) begin
        send_tail_q <= send_tail_q + fifo_ptr_t'(1);
      end
      if (send_pop) begin
        send_head_q <= send_head_q + fifo_ptr_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_push) begin
      send_fifo_q[send_tail_q[FifoPtrW-2:0]] <= s1_cluster_q;
    end
  end

  // MASTER MESSAGES
  logic       rx_valid_q;
  msg_type_e  rx_type_q;
  epoch_t     rx_epoch_q;
  requester_t rx_requester_q;
  logic       link_up_q;
  logic       master_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_q     <= 1'b0;
      rx_type_q      <= MsgLockReq;
      rx_epoch_q     <= '0;
      rx_requester_q <= '0;
      link_up_q      <= 1'b0;
    end else begin
      rx_valid_q     <= msg_rx.valid[master_socket];
      rx_type_q      <= msg_rx.msg[master_socket].mtype;
      rx_epoch_q     <= msg_rx.msg[master_socket].epoch;
      rx_requester_q <= msg_rx.msg[master_socket].requester;
      link_up_q      <= linkstat.link_up[master_socket];
    end
  end

  // The master's own socket reaches it through the loopback, which has no
  // link state of its own.
  assign master_up = link_up_q || master_socket == socket_id;

  // Restart is a level while the master link is down, so an entry whose
  // LockReq left during the outage is faulted as well. The master's Init is
  // taken from the delivery port rather than rx_valid_q. The messenger takes
  // the Init one cycle before that delivery, drops the LockReqs it already
  // held and keeps the one handed over in that cycle or later for the master's
  // new incarnation. Those entries stay waiting.
  logic restart;

  assign restart = (msg_rx.valid[master_socket] && msg_rx.msg[master_socket].mtype == MsgInit) ||
      !master_up;

  // LOCKREQ SENDER
  // The output register also carries the Unlock that answers a Grant with no
  // selected entry, ahead of any LockReq.
  logic       tx_valid_q;
  logic       tx_unlock_q;
  cluster_t   tx_cluster_q;
  msg_tx_t    tx_flit_q;
  msg_tx_t    lock_req_flit;
  msg_tx_t    unlock_flit;
  logic       tx_free;
  logic       tx_fire;
  logic       tx_lockreq;
  logic       lockreq_fire;
  logic       unlock_owed_q;
  logic       unlock_load;
  epoch_t     unlock_epoch_q;
  requester_t unlock_requester_q;

  // LockReq handed to the messenger in the previous cycle. The loopback of a
  // relay's own socket has no fence and keeps nothing across an Init.
  logic       handed_q;
  cluster_t   handed_cluster_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_q <= 1'b0;
    end else begin
      handed_q <= lockreq_fire && master_socket != socket_id;
    end
  end

  always_ff @(posedge clk) begin
    handed_cluster_q <= tx_cluster_q;
  end

  assign tx_free = !tx_valid_q || msg_tx.ready;
  assign unlock_load = unlock_owed_q && tx_free && !restart;
  assign tx_fire = tx_valid_q && msg_tx.ready;
  assign lockreq_fire = tx_fire && !tx_unlock_q;
  assign tx_lockreq = tx_valid_q && !tx_unlock_q;

  // While the master link is down the queue is emptied one place per cycle,
  // because its entries are faulted and a cluster may queue again. A place
  // whose entry no longer waits to send is skipped the same way.
  assign send_discard = !master_up || state_q[send_cluster] != EntSend ||
      (tx_lockreq && tx_cluster_q == send_cluster);
  assign send_pop = !send_empty && (send_discard || (tx_free && !unlock_owed_q));
  assign send_load = send_pop && !send_discard;

  always_comb begin
    lock_req_flit               = '0;
    lock_req_flit.dst           = socket_mask_t'(1) << master_socket;
    lock_req_flit.msg.mtype     = MsgLockReq;
    lock_req_flit.msg.src       = socket_id;
    lock_req_flit.msg.requester = requester_of(socket_id, send_cluster);
    lock_req_flit.msg.tenant    = tenant_q[send_cluster];
    lock_req_flit.msg.lclass    = class_q[send_cluster];
  end

  always_comb begin
    unlock_flit               = '0;
    unlock_flit.dst           = socket_mask_t'(1) << master_socket;
    unlock_flit.msg.mtype     = MsgUnlock;
    unlock_flit.msg.src       = socket_id;
    unlock_flit.msg.epoch     = unlock_epoch_q;
    unlock_flit.msg.requester = unlock_requester_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q  <= 1'b0;
      tx_unlock_q <= 1'b0;
    end else if (unlock_load || send_load) begin
      tx_valid_q  <= 1'b1;
      tx_unlock_q <= unlock_load;
    end else if (msg_tx.ready || (restart && tx_unlock_q)) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (unlock_load) begin
      tx_flit_q <= unlock_flit;
    end else if (send_load) begin
      tx_cluster_q <= send_cluster;
      tx_flit_q    <= lock_req_flit;
    end
  end

  assign msg_tx.valid = rst_n && tx_valid_q;
  assign msg_tx.flit  = tx_flit_q;

  // MESSAGE DECODE
  logic          rx_ours;
  cluster_t      rx_cluster;
  logic          rx_deny;
  logic          rx_stop;
  logic          rx_grant;
  logic          rx_abort;
  cluster_mask_t deny_hit;
  cluster_mask_t select_hit;
  cluster_mask_t grant_hit;
  cluster_mask_t abort_hit;
  logic          stale_drop;

  assign rx_ours = rx_requester_q[RequesterW-1-:SocketW] == socket_id;
  assign rx_cluster = rx_requester_q[ClusterW-1:0];
  assign rx_deny = rx_valid_q && rx_type_q == MsgDeny && rx_ours;
  assign rx_stop = rx_valid_q && rx_type_q == MsgStopReq && rx_ours;
  assign rx_grant = rx_valid_q && rx_type_q == MsgGrant && rx_ours;
  assign rx_abort = rx_valid_q && rx_type_q == MsgAbort;

  // Abort matches by epoch alone, because only one entry of the socket can be
  // selected or granted in an epoch. While the master link is down an entry
  // that has not sent its LockReq is faulted too, except the one offered to the
  // messenger, which cannot be withdrawn and moves on to EntWait first.
  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      logic named;
      logic held;
      logic unsent;
      logic kept;
      named = rx_cluster == cluster_t'(c);
      held = state_q[c] == EntSelected || state_q[c] == EntGranted;
      unsent = state_q[c] == EntSend && !(tx_lockreq && tx_cluster_q == cluster_t'(c));
      kept = handed_q && handed_cluster_q == cluster_t'(c) && master_up;
      deny_hit[c] = rx_deny && named && state_q[c] == EntWait;
      select_hit[c] = rx_stop && named && state_q[c] == EntWait;
      grant_hit[c] = rx_grant && named && state_q[c] == EntSelected && epoch_q[c] == rx_epoch_q;
      abort_hit[c]  = (restart && (held || (state_q[c] == EntWait && !kept))) ||
          (!master_up && unsent) || (rx_abort && held && epoch_q[c] == rx_epoch_q);
    end
  end

  // Messages naming one of our entries that do not apply to it
  always_comb begin
    stale_drop = 1'b0;
    if (rx_ours && !restart) begin
      if ((rx_deny || rx_stop) && state_q[rx_cluster] != EntWait) begin
        stale_drop = 1'b1;
      end
      if (rx_grant && !grant_hit[rx_cluster]) begin
        stale_drop = 1'b1;
      end
      if (rx_abort && !abort_hit[rx_cluster] && state_q[rx_cluster] != EntExec) begin
        stale_drop = 1'b1;
      end
    end
  end

  // EMPTY UNLOCK
  // A Grant whose request was already answered, after a link loss, still
  // holds the master in its epoch. The Unlock ends the epoch without any
  // access. The master's Init drops an Unlock still owed or waiting in the
  // output register, because its epoch belongs to the master's old incarnation.
  logic grant_orphan;

  assign grant_orphan = rx_grant && !grant_hit[rx_cluster];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unlock_owed_q <= 1'b0;
    end else if (restart) begin
      unlock_owed_q <= 1'b0;
    end else if (grant_orphan) begin
      unlock_owed_q <= 1'b1;
    end else if (unlock_load) begin
      unlock_owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_orphan) begin
      unlock_epoch_q     <= rx_epoch_q;
      unlock_requester_q <= rx_requester_q;
    end
  end

  // DROP AND DENY EVENTS
  logic    stale_q;
  logic    deny_valid_q;
  tenant_t deny_tenant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q      <= 1'b0;
      deny_valid_q <= 1'b0;
    end else begin
      stale_q      <= stale_drop;
      deny_valid_q <= |(deny_hit & ~abort_hit);
    end
  end

  always_ff @(posedge clk) begin
    deny_tenant_q <= tenant_q[rx_cluster];
  end

  assign events.intake_stale = stale_q;
  assign events.deny_valid   = deny_valid_q;
  assign events.deny_tenant  = deny_tenant_q;

  // EXECUTOR LAUNCH
  // The payload read takes the launch cycle. The op is driven from the RAM
  // output register, which holds while no other read is made.
  cluster_mask_t launch_request;
  cluster_mask_t launch_grant;
  cluster_t      launch_cluster;
  logic          launch;
  logic          start_valid_q;
  cluster_t      start_cluster_q;
  epoch_t        start_epoch_q;
  lock_class_e   start_class_q;
  lock_op_t      start_op;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      launch_request[c] = state_q[c] == EntGranted && !abort_hit[c];
    end
  end

  assign launch         = (|launch_request) && (!start_valid_q || exec.start_ready);
  assign launch_grant   = launch ? lowest_one(launch_request) : '0;
  assign launch_cluster = index_of(launch_grant);
  assign ram_read_en    = launch;
  assign ram_read_addr  = launch_cluster;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else if (launch) begin
      start_valid_q <= 1'b1;
    end else if (exec.start_ready) begin
      start_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      start_cluster_q <= launch_cluster;
      start_epoch_q   <= epoch_q[launch_cluster];
      start_class_q   <= class_q[launch_cluster];
    end
  end

  always_comb begin
    start_op             = '0;
    start_op.cluster     = start_cluster_q;
    start_op.epoch       = start_epoch_q;
    start_op.lclass      = start_class_q;
    start_op.req.op      = OpLocked;
    start_op.req.attr    = ram_read_data.attr;
    start_op.req.attr_hi = ram_read_data.attr_hi;
    start_op.req.addr    = ram_read_data.addr;
    start_op.req.src     = ram_read_data.src;
    start_op.req.tag     = ram_read_data.tag;
    start_op.req.amo     = ram_read_data.amo;
    start_op.req.size    = ram_read_data.size;
    start_op.req.operand = ram_read_data.operand;
    start_op.req.compare = ram_read_data.compare;
    start_op.req.tenant  = ram_read_data.tenant;
    start_op.req.page_hi = ram_read_data.page_hi;
  end

  assign exec.start_valid = rst_n && start_valid_q;
  assign exec.start_op    = start_op;

  // EXECUTOR OUTCOME
  logic          done_fire;
  cluster_mask_t done_hit;

  assign exec.done_ready = rst_n;
  assign done_fire       = rst_n && exec.done_valid && entry_exec[exec.done.cluster];

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      done_hit[c] = done_fire && exec.done.cluster == cluster_t'(c);
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClusters; c++) begin
        state_q[c]  <= EntFree;
        epoch_q[c]  <= '0;
        tenant_q[c] <= '0;
        class_q[c]  <= ClassUncached;
        src_q[c]    <= '0;
        tag_q[c]    <= '0;
        status_q[c] <= RspOk;
      end
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        unique case (state_q[c])
          EntFree: begin
            if (accept[c]) begin
              state_q[c] <= EntClassify;
            end
          end
          EntClassify: begin
            if (s1_valid_q && s1_cluster_q == cluster_t'(c)) begin
              state_q[c]  <= s1_proceed ? EntSend : EntRespond;
              status_q[c] <= s1_status;
              tenant_q[c] <= s1_payload_q.tenant;
              class_q[c]  <= s1_class;
              src_q[c]    <= s1_payload_q.src;
              tag_q[c]    <= s1_payload_q.tag;
            end
          end
          EntSend: begin
            if (abort_hit[c]) begin
              state_q[c]  <= EntRespond;
              status_q[c] <= RspFaultAbort;
            end else if (lockreq_fire && tx_cluster_q == cluster_t'(c)) begin
              state_q[c] <= EntWait;
            end
          end
          EntWait, EntSelected, EntGranted: begin
            if (abort_hit[c]) begin
              state_q[c]  <= EntRespond;
              status_q[c] <= RspFaultAbort;
            end else if (deny_hit[c]) begin
              state_q[c]  <= EntRespond;
              status_q[c] <= RspFaultDeny;
            end else if (select_hit[c]) begin
              state_q[c] <= EntSelected;
              epoch_q[c] <= rx_epoch_q;
            end else if (grant_hit[c]) begin
              state_q[c] <= EntGranted;
            end else if (launch_grant[c]) begin
              state_q[c] <= EntExec;
            end
          end
          EntExec: begin
            if (done_hit[c]) begin
              state_q[c]  <= EntRespond;
              status_q[c] <= exec.done.status;
            end
          end
          EntRespond: begin
            if (rsp_ready[c]) begin
              state_q[c] <= EntFree;
            end
          end
          default: begin
            state_q[c] <= EntFree;
          end
        endcase
      end
    end
  end

  // Results other than the executor's are zero
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClusters; c++) begin
      if (done_hit[c]) begin
        result_q[c] <= exec.done.result;
      end else if (accept[c]) begin
        result_q[c] <= '0;
      end
    end
  end

  // RESPONSES
  for (genvar c = 0; c < NumClusters; c++) begin : g_rsp
    assign rsp_valid[c]       = rst_n && state_q[c] == EntRespond;
    assign rsp_flit[c].dst    = src_q[c];
    assign rsp_flit[c].src    = node_of(socket_id, AgentClusterBase + c);
    assign rsp_flit[c].tag    = tag_q[c];
    assign rsp_flit[c].status = status_q[c];
    assign rsp_flit[c].result = result_q[c];
  end

endmodule
