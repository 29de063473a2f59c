// Bound assertions of the lock intake.
module pls_intake_chk
  import pls_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,

    input logic     [NumClusters-1:0] lock_req_valid,
    input logic     [NumClusters-1:0] lock_req_ready,
    input fab_req_t [NumClusters-1:0] lock_req_flit,
    input logic     [NumClusters-1:0] lock_rsp_valid,
    input logic     [NumClusters-1:0] lock_rsp_ready,
    input fab_rsp_t [NumClusters-1:0] lock_rsp_flit,

    input logic    msg_tx_valid,
    input logic    msg_tx_ready,
    input msg_tx_t msg_tx_flit,

    input logic       master_msg_valid,
    input lock_msg_t  master_msg,
    input logic       master_link_valid,
    input link_flit_t master_link_flit,

    input logic     exec_start_valid,
    input logic     exec_start_ready,
    input lock_op_t exec_start_op,
    input logic     exec_done_valid,
    input logic     exec_done_ready,
    input cluster_t exec_done_cluster,

    input logic     [NumClusters-1:0] entry_busy,
    input logic     [NumClusters-1:0] entry_exec,
    input logic                       send_push,
    input logic                       send_pop,
    input logic                       send_load,
    input logic                       master_up,
    input logic     [     ClusterW:0] send_head,
    input logic     [     ClusterW:0] send_tail,
    input logic                       ram_write_en,
    input cluster_t                   ram_write_addr,
    input logic                       ram_read_en,
    input cluster_t                   ram_read_addr
);

  logic [ClusterW:0] send_level;

  assign send_level = send_tail - send_head;

  // OPEN REQUESTS
  // An independent record of what each cluster is owed.
  logic  [NumClusters-1:0] open_q;
  tag_t                    open_tag_q[NumClusters];
  node_t                   open_src_q[NumClusters];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        if (lock_req_valid[c] && lock_req_ready[c]) begin
          open_q[c]     <= 1'b1;
          open_tag_q[c] <= lock_req_flit[c].tag;
          open_src_q[c] <= lock_req_flit[c].src;
        end else if (lock_rsp_valid[c] && lock_rsp_ready[c]) begin
          open_q[c] <= 1'b0;
        end
      end
    end
  end

  // CLUSTER CHANNELS
  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_req_valid[c] && !lock_req_ready[c] |=> lock_req_valid[c]);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_req_valid[c] && !lock_req_ready[c] |=> $stable(
        lock_req_flit[c]
    ));

    a_req_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_req_valid[c] |-> lock_req_flit[c].op == OpLocked);

    // A second locked request before the first is answered is the cluster's error
    a_req_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_req_valid[c] |-> !entry_busy[c] && !open_q[c]);

    a_rsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_rsp_valid[c] && !lock_rsp_ready[c] |=> lock_rsp_valid[c]);

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_rsp_valid[c] && !lock_rsp_ready[c] |=> $stable(
        lock_rsp_flit[c]
    ));

    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_rsp_valid[c] |-> open_q[c] && lock_rsp_flit[c].tag == open_tag_q[c] &&
        lock_rsp_flit[c].dst == open_src_q[c]);

    a_entry_tracks_open :
    assert property (@(posedge clk) disable iff (!rst_n) entry_busy[c] == open_q[c]);
  end

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lock_req_valid & lock_req_ready));

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> lock_req_ready == '0 && !exec_done_ready && lock_rsp_valid == '0 &&
      !msg_tx_valid && !exec_start_valid);

  // LOCKREQ AND EMPTY UNLOCK
  logic init_in;
  logic grant_in;
  logic init_ack_out;

  assign init_in = master_msg_valid && master_msg.mtype == MsgInit;
  assign grant_in = master_msg_valid && master_msg.mtype == MsgGrant &&
      master_msg.requester[RequesterW-1-:SocketW] == socket_id;
  assign init_ack_out = master_link_valid && master_link_flit.msg_valid &&
      master_link_flit.msg.mtype == MsgInitAck;

  // The master's Init, or the loss of its link, withdraws a waiting Unlock
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid && !msg_tx_ready && !((init_in || !master_up) &&
      msg_tx_flit.msg.mtype == MsgUnlock) |=> msg_tx_valid);

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid && !msg_tx_ready |=> !msg_tx_valid || $stable(
      msg_tx_flit
  ));

  // After the socket's InitAck an Unlock answers only a Grant delivered since
  // the master's Init. Epoch numbers start again at the master's reset, so the
  // record is by epoch number and cleared at every Init.
  localparam int unsigned NumEpochs = 1 << EpochW;

  logic [NumEpochs-1:0] grant_since_init_q;
  logic                 init_acked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_since_init_q <= '0;
      init_acked_q <= 1'b0;
    end else if (init_in) begin
      grant_since_init_q <= '0;
      init_acked_q <= 1'b0;
    end else begin
      if (grant_in) begin
        grant_since_init_q[master_msg.epoch] <= 1'b1;
      end
      if (init_ack_out) begin
        init_acked_q <= 1'b1;
      end
    end
  end

  a_no_old_unlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid && msg_tx_ready && msg_tx_flit.msg.mtype == MsgUnlock && init_acked_q |->
      grant_since_init_q[msg_tx_flit.msg.epoch])
  else $error("Unlock of an epoch opened before the master's Init sent after InitAck");

  // The messenger keeps a LockReq handed over in the cycle before the master's
  // Init is delivered and sends it after the InitAck, so that request is not
  // answered at the Init while the link is up.
  logic     handed_q;
  cluster_t handed_cluster_q;
  logic     kept_q;
  cluster_t kept_cluster_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_q <= 1'b0;
      kept_q   <= 1'b0;
    end else begin
      handed_q <= msg_tx_valid && msg_tx_ready && msg_tx_flit.msg.mtype == MsgLockReq &&
          master_socket != socket_id;
      kept_q <= handed_q && init_in && master_up;
    end
  end

  always_ff @(posedge clk) begin
    handed_cluster_q <= msg_tx_flit.msg.requester[ClusterW-1:0];
    kept_cluster_q   <= handed_cluster_q;
  end

  a_init_keeps_lockreq :
  assert property (@(posedge clk) disable iff (!rst_n) kept_q |-> !lock_rsp_valid[kept_cluster_q])
  else $error("request answered at the master's Init with its LockReq kept for the InitAck");

  c_init_keeps_lockreq :
  cover property (@(posedge clk) disable iff (!rst_n) kept_q);

  a_tx_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid |-> msg_tx_flit.msg.mtype inside {MsgLockReq, MsgUnlock} &&
      msg_tx_flit.msg.src == socket_id &&
      msg_tx_flit.dst == socket_mask_t'(1) << master_socket &&
      msg_tx_flit.msg.requester[RequesterW-1-:SocketW] == socket_id);

  a_tx_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid && msg_tx_flit.msg.mtype == MsgLockReq |->
      open_q[msg_tx_flit.msg.requester[ClusterW-1:0]]);

  // The intake's Unlock answers a Grant that found nothing to execute
  a_unlock_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_tx_valid && msg_tx_flit.msg.mtype == MsgUnlock |-> !msg_tx_flit.msg.debt &&
      !(exec_start_valid && exec_start_op.cluster == msg_tx_flit.msg.requester[ClusterW-1:0]));

  // EXECUTOR
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_start_valid && !exec_start_ready |=> exec_start_valid);

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_start_valid && !exec_start_ready |=> $stable(
      exec_start_op
  ));

  a_start_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_start_valid |-> entry_exec[exec_start_op.cluster] &&
      exec_start_op.req.op == OpLocked && exec_start_op.req.tag == open_tag_q[exec_start_op.cluster]);

  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_done_valid |-> entry_exec[exec_done_cluster] &&
      !(exec_start_valid && exec_start_op.cluster == exec_done_cluster));

  a_done_ready :
  assert property (@(posedge clk) disable iff (!rst_n) exec_done_ready);

  // LOCKREQ QUEUE
  a_send_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_push |-> send_level < (ClusterW + 1)'(NumClusters) || send_pop);

  a_send_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) send_pop |-> send_level != '0);

  a_send_level :
  assert property (@(posedge clk) disable iff (!rst_n) send_level <= (ClusterW + 1)'(NumClusters));

  a_send_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) send_load |-> master_up && send_pop);

  // PAYLOAD RAM
  a_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write_en && ram_read_en && ram_write_addr == ram_read_addr));

  // COVERAGE
  c_tx_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) msg_tx_valid && !msg_tx_ready);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &entry_busy);

endmodule

bind pls_intake pls_intake_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .socket_id        (socket_id),
    .master_socket    (master_socket),
    .lock_req_valid   (u_front.req_valid),
    .lock_req_ready   (u_front.req_ready),
    .lock_req_flit    (u_front.req_flit),
    .lock_rsp_valid   (rsp_valid),
    .lock_rsp_ready   (rsp_ready),
    .lock_rsp_flit    (rsp_flit),
    .msg_tx_valid     (msg_tx.valid),
    .msg_tx_ready     (msg_tx.ready),
    .msg_tx_flit      (msg_tx.flit),
    .master_msg_valid (msg_rx.valid[master_socket]),
    .master_msg       (msg_rx.msg[master_socket]),
    .master_link_valid(u_xmsg.link_tx_valid[master_socket]),
    .master_link_flit (u_xmsg.link_tx_flit[master_socket]),
    .exec_start_valid (exec.start_valid),
    .exec_start_ready (exec.start_ready),
    .exec_start_op    (exec.start_op),
    .exec_done_valid  (exec.done_valid),
    .exec_done_ready  (exec.done_ready),
    .exec_done_cluster(exec.done.cluster),
    .entry_busy       (entry_busy),
    .entry_exec       (entry_exec),
    .send_push        (send_push),
    .send_pop         (send_pop),
    .send_load        (send_load),
    .master_up        (master_up),
    .send_head        (send_head_q),
    .send_tail        (send_tail_q),
    .ram_write_en     (ram_write_en),
    .ram_write_addr   (ram_write_addr),
    .ram_read_en      (ram_read_en),
    .ram_read_addr    (ram_read_addr)
);
