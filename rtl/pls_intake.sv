// Locked-request intake with classification, tenant policy and the per-cluster lock table.
module pls_intake
  import pls_pkg::*;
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

  // Request fields kept in the payload RAM
  typedef struct packed {
    mem_attr_e attr;
    mem_attr_e attr_hi;
    paddr_t    addr;
    node_t     src;
    tag_t      tag;
    amo_op_e   amo;
    amo_size_e size;
    operand_t  operand;
    operand_t  compare;
    tenant_t   tenant;
    page_num_t page_hi;
  } payload_t;

  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned SpanW = 4;  // bytes past the first, up to 15
  localparam int unsigned FifoPtrW = ClusterW + 1;

  typedef logic [NumClusters-1:0] cluster_mask_t;
  typedef logic [FifoPtrW-1:0] fifo_ptr_t;

  function automatic cluster_mask_t lowest_one(cluster_mask_t request);
    return request & (~request + cluster_mask_t'(1));
  endfunction

  function automatic cluster_t index_of(cluster_mask_t onehot);
    cluster_t index = '0;
    for (int i = 0; i < NumClusters; i++) begin
      if (onehot[i]) begin
        index |= cluster_t'(i);
      end
    end
    return index;
  endfunction

  // The data, byte enables and poison of a locked request are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic payload_t payload_of(fab_req_t request);
    payload_t payload;
    payload.attr    = request.attr;
    payload.attr_hi = request.attr_hi;
    payload.addr    = request.addr;
    payload.src     = request.src;
    payload.tag     = request.tag;
    payload.amo     = request.amo;
    payload.size    = request.size;
    payload.operand = request.operand;
    payload.compare = request.compare;
    payload.tenant  = request.tenant;
    payload.page_hi = request.page_hi;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FLAT CHANNEL VIEWS
  cluster_mask_t                   req_valid;
  cluster_mask_t                   req_ready;
  fab_req_t      [NumClusters-1:0] req_flit;
  cluster_mask_t                   rsp_valid;
  cluster_mask_t                   rsp_ready;
  fab_rsp_t      [NumClusters-1:0] rsp_flit;

  for (genvar c = 0; c < NumClusters; c++) begin : g_port
    assign req_valid[c]      = lock_req[c].valid;
    assign req_flit[c]       = lock_req[c].flit;
    assign lock_req[c].ready = req_ready[c];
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

  // REQUEST PICK
  // The pick is registered and offered as ready in the next cycle, which the
  // source's held valid allows. A cluster whose entry is busy is left out, so
  // a second request waits at the port instead of overwriting the first.
  cluster_mask_t pick_request;
  cluster_mask_t pick_masked;
  cluster_mask_t pick_grant;
  cluster_mask_t pick_q;
  cluster_t      pick_cluster_q;
  cluster_mask_t rr_mask_q;  // clusters after the last winner
  cluster_mask_t accept;

  assign pick_request = req_valid & ~entry_busy & ~pick_q;
  assign pick_masked  = pick_request & rr_mask_q;
  assign pick_grant   = (|pick_masked) ? lowest_one(pick_masked) : lowest_one(pick_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q         <= '0;
      pick_cluster_q <= '0;
      rr_mask_q      <= '0;
    end else begin
      pick_q <= pick_grant;
      if (|pick_request) begin
        pick_cluster_q <= index_of(pick_grant);
        for (int c = 0; c < NumClusters; c++) begin
          rr_mask_q[c] <= c > int'(index_of(pick_grant));
        end
      end
    end
  end

  assign req_ready = pick_q & {NumClusters{rst_n}};
  assign accept    = pick_q & req_valid;

  // PAYLOAD SELECT
  payload_t      [NumClusters-1:0] req_payload;
  cluster_mask_t                   req_locked;
  payload_t                        pick_payload;

  for (genvar c = 0; c < NumClusters; c++) begin : g_payload
    assign req_payload[c] = payload_of(req_flit[c]);
    assign req_locked[c]  = req_flit[c].op == OpLocked;
  end

  always_comb begin
    pick_payload = '0;
    for (int c = 0; c < NumClusters; c++) begin
      pick_payload |= req_payload[c] & {PayloadW{pick_q[c]}};
    end
  end

  // CLASSIFY STAGE REGISTER
  logic     s1_valid_q;
  cluster_t s1_cluster_q;
  logic     s1_locked_q;
  payload_t s1_payload_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= |accept;
    end
  end

  always_ff @(posedge clk) begin
    if (|pick_q) begin
      s1_cluster_q <= pick_cluster_q;
      s1_locked_q  <= |(req_locked & pick_q);
      s1_payload_q <= pick_payload;
    end
  end

  // CLASSIFICATION
  logic        [    SpanW-1:0] s1_span;
  logic        [PageOffsetW:0] s1_page_last;
  logic        [LineOffsetW:0] s1_line_last;
  logic                        s1_cross_page;
  logic                        s1_cross_line;
  logic                        s1_malformed;
  logic                        s1_not_lock;
  lock_class_e                 s1_class;
  policy_e                     s1_policy;
  logic                        s1_proceed;
  logic                        s1_count;
  rsp_status_e                 s1_status;

  always_comb begin
    unique case (s1_payload_q.size)
      Size2:   s1_span = SpanW'(1);
      Size4:   s1_span = SpanW'(3);
      Size8:   s1_span = SpanW'(7);
      Size16:  s1_span = SpanW'(15);
      default: s1_span = '0;
    endcase
  end

  assign s1_page_last = {1'b0, s1_payload_q.addr[PageOffsetW-1:0]} + (PageOffsetW + 1)'(s1_span);
  assign s1_line_last = {1'b0, s1_payload_q.addr[LineOffsetW-1:0]} + (LineOffsetW + 1)'(s1_span);
  assign s1_cross_page = s1_page_last[PageOffsetW];
  assign s1_cross_line = s1_line_last[LineOffsetW];

  assign s1_malformed = !s1_locked_q || s1_payload_q.amo > AmoCas || s1_payload_q.size > Size16;
  assign s1_not_lock = !s1_cross_line && s1_payload_q.attr != AttrUncached &&
      s1_payload_q.attr != AttrMmio;

  always_comb begin
    if (s1_cross_page) begin
      s1_class = ClassSplitPage;
    end else if (s1_cross_line) begin
      s1_class = ClassSplitLine;
    end else begin
      s1_class = ClassUncached;
    end
  end

  assign s1_policy = policy[s1_payload_q.tenant][s1_class];

  // An unused policy encoding traps, so a bad table entry fails safe.
  always_comb begin
    s1_proceed = 1'b0;
    s1_count   = 1'b0;
    if (s1_malformed || s1_not_lock) begin
      s1_status = RspError;
    end else if (s1_policy == PolicyAllow) begin
      s1_status  = RspOk;
      s1_proceed = 1'b1;
    end else if (s1_policy == PolicyCount) begin
      s1_status  = RspOk;
      s1_proceed = 1'b1;
      s1_count   = 1'b1;
    end else begin
      s1_status = RspFaultTrap;
    end
  end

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

  // POLICY EVENTS
  logic    count_valid_q;
  logic    trap_valid_q;
  tenant_t policy_tenant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      trap_valid_q  <= 1'b0;
    end else begin
      count_valid_q <= s1_valid_q && s1_count;
      trap_valid_q  <= s1_valid_q && s1_status == RspFaultTrap;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      policy_tenant_q <= s1_payload_q.tenant;
    end
  end

  assign events.count_valid  = count_valid_q;
  assign events.count_tenant = policy_tenant_q;
  assign events.trap_valid   = trap_valid_q;
  assign events.trap_tenant  = policy_tenant_q;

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

  assign tx_free = !tx_valid_q || msg_tx.ready;
  assign unlock_load = unlock_owed_q && tx_free;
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
    end else if (msg_tx.ready) begin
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
  logic          restart;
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

  // Restart is a level while the master link is down, so an entry whose
  // LockReq left during the outage is faulted as well. The master's Init is
  // taken from the delivery port rather than rx_valid_q. The messenger drops
  // its queued LockReqs in the cycle before that delivery and keeps one handed
  // over in the delivery cycle, so that entry must stay waiting.
  assign restart    = (msg_rx.valid[master_socket] && msg_rx.msg[master_socket].mtype == MsgInit) ||
      !master_up;

  // Abort matches by epoch alone, because only one entry of the socket can be
  // selected or granted in an epoch. While the master link is down an entry
  // that has not sent its LockReq is faulted too, except the one offered to the
  // messenger, which cannot be withdrawn and moves on to EntWait first.
  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      logic named;
      logic held;
      logic unsent;
      named = rx_cluster == cluster_t'(c);
      held = state_q[c] == EntSelected || state_q[c] == EntGranted;
      unsent = state_q[c] == EntSend && !(tx_lockreq && tx_cluster_q == cluster_t'(c));
      deny_hit[c] = rx_deny && named && state_q[c] == EntWait;
      select_hit[c] = rx_stop && named && state_q[c] == EntWait;
      grant_hit[c] = rx_grant && named && state_q[c] == EntSelected && epoch_q[c] == rx_epoch_q;
      abort_hit[c]  = (restart && (held || state_q[c] == EntWait)) || (!master_up && unsent) ||
          (rx_abort && held && epoch_q[c] == rx_epoch_q);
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
  // access.
  logic grant_orphan;

  assign grant_orphan = rx_grant && !grant_hit[rx_cluster];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
